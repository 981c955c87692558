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

Results
-------

The figures below were measured with ``make power-idle`` on the design as it
stands, with gating only in ``lfa_pwr_csr``.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - flop bits with a running clock per idle cycle, large build
     - under 5%
     - 98.2% (128,647 of 130,954 bits)
   * - flop bits behind clock gates
     -
     - 2,339 behind 58 gates, all in ``lfa_pwr_csr``

The target is missed because no unit other than ``lfa_pwr_csr`` gates its
flops yet, and it is listed as a known issue. The flop bits per unit, and
how many of them run every idle cycle, were:

.. list-table::
   :header-rows: 1

   * - unit
     - flop bits
     - ungated
     - largest ungated groups (bits)
   * - ``lfa_ltx``
     - 45,236
     - 45,236
     - transmit buffers and frame rows of each link (256 per read port)
   * - ``lfa_icred``
     - 22,568
     - 22,568
     - ``seq_q`` 4,096, ``ldem_q`` 4,096, ``gedge_q`` 3,584, ``stamp_q``
       3,328, ``icnt_q`` 2,816
   * - ``lfa_rob``
     - 21,342
     - 21,342
     - ``e_q`` 4,096, ``ev_q`` 4,096, ``ct_chunk_q``, ``head_q`` and
       ``tail_q`` 1,792 each
   * - ``lfa_egrant``
     - 15,398
     - 15,398
     - ``demand_q`` 4,096, ``grant_edge_q`` 3,584, ``held_q`` 2,048,
       ``cap_q`` 1,280, ``ack_time_q`` 1,280
   * - ``lfa_ibuf``
     - 11,745
     - 11,745
     - VOQ ``count_q`` 2,816, ``head_q``, ``head_next_q`` and ``tail_q``
       2,560 each, read data 512
   * - ``lfa_lrx``
     - 11,573
     - 11,573
     - stream output registers 1,180 per stream, frame rows 256 per link
   * - ``lfa_seg``
     - 727
     - 727
     - write data 256, descriptor FIFO 168
   * - ``lfa_pwr_csr``
     - 2,363
     - 24
     - park pipeline (see above)

Most of the per-context tables in this list are due to move into register
files, which takes them out of the flop count. In an idle window the gates
of ``lfa_pwr_csr`` pass 56 bits a cycle on average, of which 32 are the load
accumulator, because the link maintenance cells (``LINK_SYNC`` and
``LINK_CREDIT``) keep the load average above zero.
