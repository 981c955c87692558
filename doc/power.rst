Power
=====

Lydd-FA saves power in two ways. It parks the fabric links it does not need,
and it stops the clock of flops that have nothing to do. Link parking is
specified in the interface specification (sections "Link parking" and
"Registers"). This page defines how we count the second one, how the figure
is measured, and what it is today.

Idle enable figure
------------------

The requirement is that with no traffic, under 5% of flop bits see an active
enable per cycle, as counted by a bound monitor. We count it like this:

* A flop bit is enabled in a cycle when its clock runs in that cycle.
* A flop behind an ``lfa_clk_gate`` wrapper is enabled only in the cycles in
  which the gate's ``en_i`` (or ``test_en_i``) is high at the rising edge.
* A flop on ``clk_i`` itself, outside every gated group, is enabled in every
  cycle, whatever its data does. An enable mux in the logic does not count as
  a gate, because the flop still toggles its clock pin.
* Latches inside the clock-gate wrappers are not counted, and neither are
  the RAM macros.

The figure is the sum over all flop bits of the share of idle cycles in
which each is enabled, divided by the number of flop bits. For example, a
design of 100,000 flop bits of which 90,000 sit behind gates that are never
open, and 10,000 run ungated, scores 10%.

Measurement
-----------

``make power-idle`` measures the large build in three steps.

1. Yosys reads the design as ``make elab`` does, maps the memories to flops
   and writes the netlist. Every flop is assigned to its clock net, which is
   either ``clk_i`` or the ``gclk_o`` of one clock-gate instance. A flop on
   any other clock fails the measurement.
2. A testbench (``dv/power/tb_lfa_power.sv``) connects two adapters link to
   link, resets them, enables them as peers of each other and waits until
   every link is ``UP`` and both directions are synchronised. After another
   4,096 cycles it opens a window of 32,768 cycles with no host traffic and
   no register access. A monitor bound into every ``lfa_clk_gate`` counts
   the cycles of the window in which its gate was open, and prints the count
   at the end.
3. ``scripts/power_idle.py`` combines both for the first adapter. A gate in
   the netlist without a simulation count, or the reverse, a missing window,
   an unparsed line or a failed simulation fails the target. A missing
   number is never taken as zero.

The target exits with an error when the figure is 5% or more. The report is
written to ``build/power-large/report.txt``.

The two adapters are connected directly, without the switch-element model,
so nothing answers ``PARK``. The window is therefore measured with every
link unparked and automatic parking off, and the gating of parked links does
not show in the figure.

Gating in lfa_pwr_csr
---------------------

Every register and counter of ``lfa_pwr_csr`` sits behind a clock gate that
opens only when it can change.

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - configuration registers and ``INT_ENABLE``
     - 556
     - an APB write completes
   * - APB read data and error
     - 34
     - ``psel_i`` is high
   * - ``INT_STATUS`` and the link and park flags behind the ``LINK`` cause
     - 20 [12]
     - an APB write completes or an interrupt cause fires
   * - each counter
     - 32
     - it counts an event or is cleared
   * - load accumulators (short and long)
     - 32 each
     - the accumulator would change, that is a word moves or the average is
       not yet zero
   * - host load accumulator
     - 32
     - a host beat moves or the host load is not yet zero
   * - load average
     - 12
     - the average changes
   * - ``cell_wait`` run counter
     - 21
     - ``cell_wait`` changes or the count is below ``UNPARK_WAIT``
   * - backlog score
     - 23
     - a cell waits below the limit, or the score is above 0 and either no
       cell is offered or ``cell_wait`` has been low for ``UNPARK_WAIT``
       cycles

Every gate is also open during reset, so that the flops behind it are reset
in simulation even when ``rst_ni`` never falls. The 29 bits of the park
pipeline (link and host samples, link counts, target and park requests) run
ungated in the large build.

Gating in the data path units
-----------------------------

Every unit gates its pipeline registers, FIFOs, bitmaps and counters in
groups. Each group has one ``lfa_clk_gate`` whose enable is the condition
under which any flop of the group can change, such as a valid in the stage
before a pipeline register, an event for a counter, or a write strobe for a
FIFO. We take these from the write enables the logic already has, so no
data path gains a cycle. Each enable is ORed with ``!rst_ni``, as in
``lfa_pwr_csr``.

Where a group is written from several places, its next value is computed in
combinational logic and a concurrent assertion next to the gate checks that
it equals the current value whenever the gate is closed. A gate that closes
too early therefore fails any test that drives the unit. Where the enable is
the very condition that guards every assignment of the group (a FIFO entry
written on its push, a pipeline register loaded on its valid), the hold
cannot fail and no assertion is added. The payload of a pipeline or
forwarding register is loaded only with its valid, so while the valid is low
it keeps its old contents instead of following its input, and every reader
looks at it under the valid.

A background sweep that rewrites one flag a cycle (the stamp flags of the
loss sweep in ``lfa_rob``) opens its gate only when the flag it visits
changes. The guard-end report of the ``lfa_icred`` walker comes on every
class-0 visit, so it opens the destination gate only when it clears a guard
that is on.

The bit counts below are for the large build and come from the flop count of
``make power-idle``. A count given per link or per stream is repeated for
each link or stream.

``lfa_seg``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - cell memory write data (``wr_data_o``)
     - 256
     - a host beat is written
   * - class contexts
     - 140
     - a beat is accepted
   * - enqueue stage
     - 60
     - a cell closes, or the stage holds one
   * - enqueue FIFO
     - 242
     - a cell enters or leaves

``lfa_ibuf``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - read data of each stream
     - 256 per stream
     - the stream's read is two cycles from its grant (``rd_valid_q``)
   * - ``nonempty_q``, ``multi_q``, ``enq_known_q`` and ``deq_known_q``
     - 1,024
     - an enqueue, dequeue or flush is requested, or the E1 or D1 stage is
       valid
   * - class occupancy
     - 44
     - a slot is taken, returned or flushed
   * - free list staging, ring pointers and prefetch FIFO
     - 84, 26 and 101
     - a slot is returned or staged, a ring word moves, or a slot is
       prefetched or taken
   * - last writes of the VOQ table, flushed chains and chain walker
     - 80, 91 and 23
     - a table stage is valid, a chain is pushed or popped, or the walker
       moves

``lfa_icred``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - ``avail_q``, ``cred_q``, ``word_zero_q`` and ``seq_zero_q``
     - 1,536
     - an enqueue, a grant's credit, an operation in P2, or a
       destination-wide change
   * - ``open_q``, ``drop_q``, ``vs_pend_q`` and ``chk_q``
     - 1,024
     - a commit, a report taken or requested, an enqueue, or a
       destination-wide change
   * - epoch and guard stamp of each destination
     - 1,472
     - a RESTART_ACK is adopted
   * - destination flags and cells in flight
     - 640
     - the peer mask changes, a cell is picked or committed, a restart is
       requested or taken, a guard ends, a flush is marked or started, or a
       destination-wide change
   * - zero flags of the enqueue totals, grant edges and demand edges
     - 256 each
     - the table is written or a destination-wide change
   * - commit FIFOs, return FIFO and number FIFO
     - 195 each, 122 and 56
     - an entry is pushed or popped
   * - write and read registers of the per-VOQ tables
     - 8 to 37 each
     - the table is written, or that copy is read
   * - scheduler turn, deficits and pick
     - 95
     - a pick, a turn change or a charge
   * - cell, VOQ_STATE and GRANT registers
     - 47, 60 and 26
     - a cell is sent, a message loads or leaves, a GRANT loads
   * - hold-off counter
     - 22
     - until the hold-off ends

``lfa_ltx``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - request stage, carry, CRC and output words of the frame, with the
       first-word marks and tags of the output words
     - 410 per link
     - a word is requested or the request stage is valid
   * - pending and dead marks of the output words
     - 8 per link
     - a mark changes
   * - cell events of the frame
     - 4 per link
     - a data cell's first word moves, or the last event is cleared
   * - commit queue entries
     - 244 per link
     - a cell is committed to the link
   * - link credit counters, room and allocation
     - 345 per link
     - a LINK_CREDIT arrives, a cell is committed or started, LINK_CREDIT is
       sent, the room changes, or the link is cleared
   * - cell in transmission
     - 62 per link
     - a cell starts or is in transmission
   * - pending cells (peer, class, cost and flags of two slots)
     - 34 per link
     - a cell starts from a queue or one is pending
   * - drop and credit flags of the queue entries
     - 6 per link
     - a queue holds a cell or one is committed
   * - backlog and buffer rows
     - 25 per link
     - a cell is committed, a word is sent or dropped, rows are written or
       released
   * - LINK_INIT numbers
     - 48 per link
     - a LINK_INIT is sent or received
   * - rest of the link (queue pointers, frame output count)
     - 15 per link
     - the link is not parked, or it is finishing a park handshake
   * - commit register and link order of the dispatcher
     - 136 and 64
     - a cell is taken, or the order by backlog changes
   * - job entries of each read stream
     - 704 per stream
     - a job is pushed

``lfa_lrx``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - port word
     - 64 per link
     - a word is accepted from the gasket
   * - previous word, CRCs, payload row and header of the cell
     - 520 per link
     - a registered word is valid and the link is up
   * - granule accounting and receive limits
     - 316 per link
     - a cell is accounted or released, a control cell is popped, a
       LINK_SYNC arrives, a return or shortfall is pending, or a limit moves
   * - rest of the link (framing state, ring pointers, descriptor FIFO)
     - 215 per link
     - a word arrives and for four cycles after, the link is down or
       cleared, or a cell, return, shortfall or limit change is pending
   * - output FIFO of each write stream
     - 1,180 per stream
     - read data arrives from a link buffer
   * - cell headers of each write stream
     - 74 per stream
     - a cell is picked or a row is read

``lfa_rob``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - chunk table (``ct_valid_q``, ``ct_ctx_q``, ``ct_chunk_q``)
     - 2,944
     - a chunk is allocated or freed
   * - slot states
     - 1,536
     - a header is accepted, a cell completes, a slot is marked lost or
       returned, or a chunk is freed
   * - expected slots and missing heads
     - 768
     - a chunk is allocated or freed, release steps, or a flush resets a
       context
   * - ready bits
     - 256
     - a cell completes, a slot is marked lost or returned, release steps,
       or a flush frees or resets a context
   * - clear flags of E and evidence, and of the sent edges
     - 512 and 256
     - the table is written or a context is cleared
   * - fresh and stamp flags of the chunks
     - 128 each
     - a chunk is allocated or first written, or the sweep changes the flag
       it visits
   * - egress queues (classes 0 to 2 and class 3), beat metadata and
       output FIFO
     - 180 and 90, 43 and 1,196
     - an entry is pushed, or a beat is read
   * - forwarding and edge pipeline registers
     - 25 to 69 each
     - a write is valid or its valid has to clear, or the stage before is
       valid
   * - checked header, flush sequencer and owner idle counters
     - 38, 78 and 80
     - a header is picked, a flush is pending or running, or a class has an
       owner

``lfa_egrant``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - ``hungry_q`` and ``sent_known_q``
     - 512
     - the commit stage is valid, a VOQ_STATE updates a context, or a peer is
       cleared
   * - ``grant_known_q`` and the class-3 chunks held per node
     - 448
     - the account table is written or a peer is cleared
   * - answer time of each peer (``ack_time_q``)
     - 1,280
     - a repeated RESTART is answered, or a restart of an enabled peer ends
   * - peer flags of the restart protocol
     - 576
     - a peer is enabled or disabled, a VOQ_STATE starts, repeats or asks
       for a restart, a restart is picked or ends, a guard expires, the
       resync period ticks for a peer that wants a restart, or a pulse to
       the GRANT queue ends
   * - epochs and requested epochs
     - 256
     - a restart starts or clears a flow
   * - pending GRANT bits
     - 384
     - a GRANT is loaded or requested, or a bit is held for a peer or
       context that has gone
   * - restart sequencer, hold-off, resync and guard timers
     - 33, 22, 20 and 26
     - a restart is picked or running, until the hold-off ends, while a
       peer wants a restart, or while a guard runs
   * - source cap queue
     - 168
     - a cap is pending or pushed
   * - pacer
     - 24
     - the bucket or its flags change, so it stops once full
   * - VOQ_STATE, allocation, free and GRANT output registers
     - 26 to 80 each
     - a message or chunk is loaded, or a GRANT moves

Every gate in these units takes the free-running clock. The gates inside a
link of ``lfa_ltx`` (frame, commit queue, credit counters, cell, backlog)
also AND in the enable of the parked-link gate of that link, so that no gate
is fed by the output of another gate and each monitor counts against the
whole window. The link gate of ``lfa_lrx`` no longer looks at the park
state, so an idle link stops between control cells whether or not it is
parked.

RAM clocks
----------

The register-file and SRAM macros draw most of the idle power, because their
models charge energy on every clock edge (see "Macros" below). The RAM
wrappers therefore gate the clock of every macro in front of its clock pin,
through ``lfa_clk_gate``, one gate per row of macros:

.. list-table::
   :header-rows: 1

   * - wrapper
     - gates per macro row
     - gate open when
   * - ``lfa_ram_1r1w``
     - 2 (``u_wclk_gate``, ``u_rclk_gate``)
     - the row is written (``we_i`` and the row decode of ``waddr_i``), and
       separately the row is read (``re_i`` and the row decode of
       ``raddr_i``)
   * - ``lfa_ram_sp``
     - 1 (``u_clk_gate``)
     - the row is read or written (``en_i`` and the row decode of
       ``addr_i``)

The macro enable pins keep the same enables, so the macros see the same
accesses as before. Tables small enough to stay in flops inside the wrappers
(below 32 entries for a register file, 4,096 bits or less for a single-port
RAM) have no gate, and their flops count in the idle figure as before. The
tables that the loss sweep of ``lfa_rob`` reads in every cycle (the arrival
evidence, the sent edges and the sweep stamps) tie their read enable high, so
their read clocks keep running.

Read data hold. With the read clock stopped, a macro's output register keeps
its value, and the wrapper's row select register changes only with a read.
The register-file wrapper therefore holds its read data until the next read,
and the single-port wrapper until the next read or write, because a write
clocks the same macro row. Each wrapper states this at its top and checks it
with ``a_read_hold`` in every simulation (a cycle without a read, or without
an access for ``lfa_ram_sp``, leaves ``rdata_o`` unchanged). Before the gates
the macro models drove unknown read data in every cycle without a read, so no
unit can have relied on a longer hold. The simulations run with
``--x-assign unique``, so a gate that opened in a cycle without an access would
load random read data and fail the assertion.

Timing. The enable passes the gate's latch, which is transparent while the
clock is low, so it has to settle before the rising edge at the gate instead
of at the macro pins. The row decode compares the address bits above the macro
depth, at most three of them (eight rows, in the ibuf VOQ tables of the large
build). The port enables are mostly pipeline valids and write strobes,
registered or a few gates after flops (the header pick of ``lfa_rob_arrive``,
for example, is an OR of the stream valids). The deepest ones we found are the
reads of the record and demand tables in ``lfa_egrant_account``, which follow
the pick of ``lfa_egrant_pick`` through its round-robin trees. These paths
already ended at the macro enable pins, and the gate moves their end point
ahead by the clock-gate insertion delay. The gate also delays the macro clock
by the same amount, so the read data of each macro reaches its consumer later
by about one gate delay. The gated wrappers have not yet been through ``make
synth``, so these paths are not timed.

In the idle window of ``make power-idle`` (large build), 241 of the 250 macro
clock gates never opened. The read clocks of the three sweep tables of
``lfa_rob`` ran in every cycle, and six read clocks of the ``lfa_icred``
walker tables in half of the cycles. The idle figure itself does not change,
because no flop sits behind these gates. ``make elab`` passes with the new
latches, which are the enable latches of ``lfa_clk_gate`` like every other.

The wrappers have a testbench of their own (``dv/unit/ram``). It drives
every macro kind and both flop kinds against a reference array, with idle
cycles between the reads in which the read data must hold. With the gates,
``make lint``, ``make elab``, ``make power-idle`` and ``make formal-sim``
passed, and so did the unit tests of ``ram``, ``icred`` and ``egrant`` on both
builds, of ``rob`` on the large build, and the top-level tests ``smoke``,
``mixed_classes``, ``reorder_window``, ``park_class3`` and
``throughput_pair`` (large build) and ``timeout_race`` (small build).

Results
-------

The figures below were measured with ``make power-idle``.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - flop bits with a running clock per idle cycle, large build
     - under 5%
     - 3.92% (1,865 of 47,557 bits)
   * - flop bits behind clock gates
     -
     - 46,099 behind 238 gates
   * - macro clock gates in the RAM wrappers
     -
     - 250, of which 241 never opened in the window

The flop bits per unit, how many of them run ungated, and how many see an
open clock in an average idle cycle, were:

.. list-table::
   :header-rows: 1

   * - unit
     - flop bits
     - ungated
     - enabled per cycle
   * - ``lfa_ltx``
     - 10,988
     - 292
     - 503
   * - ``lfa_lrx``
     - 11,597
     - 169
     - 306
   * - ``lfa_rob``
     - 8,613
     - 302
     - 302
   * - ``lfa_egrant``
     - 4,279
     - 282
     - 285
   * - ``lfa_icred``
     - 6,709
     - 249
     - 273
   * - ``lfa_ibuf``
     - 2,094
     - 109
     - 109
   * - ``lfa_pwr_csr``
     - 2,548
     - 24
     - 56
   * - ``lfa_seg``
     - 727
     - 29
     - 29

What still runs at idle
-----------------------

About 1,450 flop bits stay on the free-running clock. Most of them are
pipeline valids, arbiter pointers, event pulses and small stage registers of
8 to 24 bits, each cheaper to clock than to gate. A few must run at idle
because they time the periodic work of the block:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - why it runs
   * - ``lfa_icred`` time base and resync timer
     - 41
     - guard times and the resync period of VOQ_STATE
   * - ``lfa_icred`` walker and sweep pointers
     - 16
     - the walker visits one VOQ a cycle
   * - ``lfa_rob`` loss sweep (pointer, stage, time base)
     - 43
     - the sweep visits one chunk a cycle
   * - ``lfa_ltx`` LINK_SYNC and LINK_INIT timers
     - 40
     - link-local control cells are sent every period
   * - ``lfa_lrx`` wake counters
     - 24
     - they hold the link gate open for four cycles after a word
   * - ``lfa_pwr_csr`` park pipeline
     - 24
     - load sample, link counts, target and park requests

The remaining idle activity comes from gates that open for the periodic
control cells. The quiet state of each link (queue pointers and frame output
count of ``lfa_ltx``, 15 bits per link) runs while the link is unparked, the
load accumulators of ``lfa_pwr_csr`` (two of 32 bits) run while words move, and the
frame, credit and granule gates of both link units open for the few cycles of
each LINK_SYNC and LINK_CREDIT. Together these add about 400 bits per cycle.

Power after synthesis
---------------------

``make synth`` also reports the power of the synthesised large build, as
OpenSTA computes it from simulated activity at idle and at full load, at the
slow (WC) and fast (BC) corners. It runs in four steps:

1. The OpenROAD flow synthesises the flat netlist (``synth-netlist``).
2. A wrapper testbench (``syn/lfa_power_tb.sv``) runs two top-level tests of
   the RTL in Verilator and dumps adapter 0 in one window of each
   (``synth-sim``).
3. ``syn/vcd_flat.py`` maps the RTL names of the dumps onto the pins of the
   netlist and scales the 10 ns simulation clock to the 3.0 ns clock
   (``synth-activity``).
4. OpenSTA reads each mapped dump and writes the timing, annotation and power
   reports of each corner into ``build/syn/reports``, and ``syn/report.py``
   prints the figures (``synth-sta`` and ``synth-report``).

The two windows are:

.. list-table::
   :header-rows: 1

   * - load
     - test
     - window
   * - idle
     - ``registers``
     - 1,900 cycles from cycle 2,300, after both adapters have synchronised
   * - full load
     - ``throughput_pair``
     - 5,000 cycles from 3,000 cycles after the first ingress beat of
       adapter 0

In ``throughput_pair`` each adapter sends 64 KB packets to the other at
host line rate over all eight links. The 3,000 cycles give the credit loop
time to fill the links, so that the window sees ingress, links and egress
busy together. The testbench prints the ingress and egress beats and the link
words of adapter 0 in each window, so the load of a window can be checked. In
the full-load window of the present design, ``make synth-sim`` counted
5,000 ingress and 5,000 egress beats, and 25,578 link words sent and 25,215
received (64% and 63% of the eight links). The idle window saw one
ingress beat and the periodic control cells (46 link words sent, 42
received). The make variables ``SYN_IDLE_START``, ``SYN_IDLE_CYCLES``,
``SYN_FULL_START`` and ``SYN_FULL_CYCLES`` move the windows.

Name mapping
~~~~~~~~~~~~

``read_vcd`` annotates netlist pins, not nets, and finds each one by its
OpenSTA path name. Yosys names every flop after the register bit it holds,
followed by its own generic flop type, and it keeps the RTL names of many
nets. ``vcd_flat.py`` reads the netlist and the liberty files
and gives a value to three kinds of pin:

* the output of every flop and latch, from the register bit of its name;
* the driver pin of every net that kept an RTL name;
* the ports of ``lfa_top``.

A flop of the ``DFFASRHQN`` type has only an inverted output, so its ``QN``
pin takes the inverted register value. Every scalar pin gets a variable of its
own under the OpenSTA spelling of its name, with the Verilog escape dropped
and the brackets escaped. For example, bit 0 of ``alloc_o`` in
``lfa_egrant`` becomes:

.. code-block:: text

   netlist instance   \u_egrant.alloc_o[0]$_DFFE_PN0P_  (pin QN)
   VCD variable       u_egrant.alloc_o\[0\]$_DFFE_PN0P_/QN

The pins without a value, which are mostly the outputs of the gates between
the registers, take the activity that OpenSTA propagates from the annotated
pins through each cell's function. The output of a clock gate takes the
activity of its clock and enable.

The power step checks the mapping before it writes any power figure. It
counts the flop outputs that took their activity from the VCD, writes the
count into the annotation report with OpenSTA's own annotation summary, and
fails when fewer than 90% of them did (``SYN_ANNOTATED_MIN``). The names of
the first 100 flop outputs without VCD activity are listed there too.
``report.py`` fails again when an annotation section, a power group or any
other figure it prints is missing or cannot be parsed.

Power on an existing netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis of the large build takes hours. ``make synth-power`` runs the
simulation, mapping, OpenSTA and report steps again on the netlist already in
``build/syn``, and ``SYN_NETLIST`` points it at another one:

.. code-block:: text

   make synth-power
   make synth-power SYN_NETLIST=/path/to/1_2_yosys.v SYN_BUILD=build/syn-other

``make synth-activity`` runs the simulation and mapping alone, ``make
synth-sta`` the timing and power runs of OpenSTA from the mapped dumps that
are there, and ``make synth-report`` prints the figures of the reports. Note
that the dumps must come from the same RTL as the netlist. A flop whose
register was renamed loses its activity, and below the minimum share the
power step fails.

Macros
~~~~~~

The liberty models of the PDK's ``fakeram`` and ``fakeregfile`` macros charge
a fixed energy on every rising and falling clock edge, whether or not the
macro is enabled, and a small energy per input transition. Without clock
gates their share is therefore nearly the same at idle and at full load, and
it says nothing about how often the RAMs are used. The RAM clock gates (section
"RAM clocks") stop the clock pin of every macro row in cycles without an
access, so with them the macro share follows the accesses. The standard-cell groups of the report
(sequential, combinational and clock) are the part that follows the activity,
and ``report.py`` prints their sum next to the total.

Results
~~~~~~~

Measured with ``make synth`` on the flat large build, before the RAM clock
gates were added. Every flop output of the netlist (46,844) took its activity
from the simulation at both loads. ``make synth`` has not been run on the
gated wrappers, so the table does not show their effect.

.. list-table::
   :header-rows: 1

   * - corner and load
     - total
     - macros
     - standard cells
   * - WC, idle
     - 270.1 mW
     - 267.0 mW
     - 3.2 mW
   * - WC, full load
     - 309.3 mW
     - 270.2 mW
     - 39.1 mW
   * - BC, idle
     - 321.0 mW
     - 316.6 mW
     - 4.4 mW
   * - BC, full load
     - 391.6 mW
     - 323.8 mW
     - 67.9 mW
