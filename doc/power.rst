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
   * - load accumulator
     - 32
     - a word moves or the average is not yet zero
   * - load average
     - 12
     - the average changes
   * - ``cell_wait`` run counter
     - 21
     - ``cell_wait`` changes or the count is below ``UNPARK_WAIT``

Every gate is also open during reset, so that the flops behind it are reset
in simulation even when ``rst_ni`` never falls. The 24 bits of the park
pipeline (sample, link counts, target and park requests) run ungated.

Gating in the data path units
-----------------------------

The data path units gate their pipeline registers, FIFOs, bitmaps and
counters in groups. Each group has one ``lfa_clk_gate`` whose enable is the
condition under which any flop of the group can change, such as a valid in
the stage before a pipeline register, an event for a counter, or a write
strobe for a FIFO. Each enable is ORed with ``!rst_ni``, as in
``lfa_pwr_csr``. The next value of every group is computed in
combinational logic, and a concurrent assertion next to the gate checks that
it equals the current value whenever the gate is closed. A gate that closes
too early therefore fails any test that drives the unit.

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

``lfa_ltx``:

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - gate open when
   * - request stage, carry, CRC and output words of the frame
     - 398 per link
     - a word is requested or the request stage is valid
   * - commit queue entries
     - 244 per link
     - a cell is committed to the link
   * - link credit counters, room and allocation
     - 345 per link
     - a LINK_CREDIT arrives, a cell is committed or started, LINK_CREDIT is
       sent, the room changes, or the link is cleared
   * - rest of the link (sequencer, park state)
     - 101 per link
     - the link is not parked, or it is finishing a park handshake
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
   * - rest of the link (ring pointers, descriptor FIFO)
     - 215 per link
     - the link is not parked, a word arrives, or the link is busy
   * - output FIFO of each write stream
     - 1,180 per stream
     - read data arrives from a link buffer
   * - cell headers of each write stream
     - 74 per stream
     - a cell is picked or a row is read

Every gate in these units takes the free-running clock. The gates inside a
link (frame, commit queue, credit counters and granule accounting) also AND
in the enable of the parked-link gate of that link, so that no gate is fed
by the output of another gate and each monitor counts against the whole
window.

A few counters must run at idle and stay ungated: the time base of the
restart sequencer of ``lfa_egrant`` (``now_q``, which times the guard and
resync periods) and the ``LINK_SYNC`` and ``LINK_INIT`` repeat timers of
``lfa_ltx``.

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
     - 46.77% (22,128 of 47,312 bits)
   * - flop bits behind clock gates
     -
     - 27,911 behind 135 gates

The target is missed, and it stays in the known-issues list. The flop bits
per unit, how many of them run ungated, and how many see an open clock in an
average idle cycle, were:

.. list-table::
   :header-rows: 1

   * - unit
     - flop bits
     - ungated
     - enabled per cycle
     - largest ungated groups (bits)
   * - ``lfa_rob``
     - 8,612
     - 8,612
     - 8,612
     - ``ct_chunk_q`` 1,792, ``state_q`` 1,536, ``u_out.fifo_q`` 1,196
   * - ``lfa_icred``
     - 6,650
     - 6,650
     - 6,650
     - ``u_dest.gstamp_q`` 1,344, ``u_pick.avail_q`` 512, ``u_pick.cred_q`` 512
   * - ``lfa_egrant``
     - 4,279
     - 2,039
     - 2,039
     - ``u_queue.ctx_q`` 256, ``u_restart.epoch_q`` 128, ``u_restart.req_epoch_q`` 128
   * - ``lfa_lrx``
     - 11,597
     - 169
     - 1,972
     - ``u_vs.body_q`` 59, ``u_grant.body_q`` 26, ``g_stream[0].u_stream.row_q`` 6
   * - ``lfa_ltx``
     - 10,988
     - 876
     - 1,768
     - ``u_dispatch.commit_entry_q`` 122, ``u_dispatch.ahead_q`` 64, ``init_count_q`` 20
   * - ``lfa_ibuf``
     - 2,094
     - 558
     - 558
     - ``u_free.pf_q`` 80, ``u_free.stage_q`` 80, ``occ_q`` 44
   * - ``lfa_seg``
     - 727
     - 471
     - 471
     - ``fifo_desc_q`` 168, ``fifo_voq_q`` 64, ``pkt_beats_q`` 48
   * - ``lfa_pwr_csr``
     - 2,363
     - 24
     - 56
     - ``u_park.park_req_q`` 8, ``u_load.links_down_q`` 4, ``u_load.links_up_q`` 4

The per-context bitmaps and tables of ``lfa_icred`` and ``lfa_rob`` are not
gated yet and make up most of what is left. In the other units the gates
are closed in almost every idle cycle. The parked-link gates of ``lfa_ltx``
and ``lfa_lrx`` stay open, because the window is measured with every link
unparked, and the periodic ``LINK_SYNC`` and ``LINK_CREDIT`` cells open the
frame and counter gates of each link for a few cycles now and then.
