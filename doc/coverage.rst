Code coverage
=============

We measure line and branch coverage of the RTL with Verilator's
``--coverage-line`` instrumentation. ``make coverage`` builds every unit
testbench and the top-level testbench with it, runs the unit testbenches on
both builds with seeds 1 and 2 and the top-level tests of the CI list
(``dv/tests.list``) on their own seeds, and merges the data files with
``verilator_coverage``. The long list is left out to keep the run time
down, so its runs are not part of the figure.

Counting
--------

A line is a source line of an RTL file that Verilator gives a coverage
point, and it is hit when its count is above zero. A branch is every point
that is not a plain block: the taken and not-taken arm of an ``if``, each
``else if`` arm, each case item, and both arms of a conditional operator.
The same point in several instances, or in both builds, counts once and is
hit when any of them hit it. Code that only one build elaborates is counted
from that build. Assertions and cover statements carry no line or branch
points, but the simulation-only logic that some assertions read (for
example the chunk ownership bitmap of ``lfa_egrant_pool``) is counted like
the rest. Nothing is excluded.

The target is 90% of lines and 90% of branches over the whole RTL.
``make coverage`` fails when a run fails, when a run left no data file,
when a unit has no points, and when either figure is under the target. A
test of the known-issues list that fails writes no data, because Verilator
writes its data only at a normal finish, and the target then reports it and
leaves it out of the figure.

Results are in ``$(BUILD)/coverage``: ``per_unit.txt`` and ``per_file.txt``
hold the figures, ``uncovered.txt`` lists every line and branch that no run
reached, and ``annotated/`` holds the sources with the count of every point.

Results
-------

The figures below come from the builds and runs of ``make coverage`` on the
present tree: the 24 unit testbench runs and the 67 runs of the CI list.
Every run passed except the three known issues (``csr_map`` on both builds
and ``throughput4``), which wrote no data. The unit part ran under the
target's own runner, and the top-level part was driven with the same build
and run commands in two streams because of machine load, so the target has
not yet been run end to end as one command.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - branches taken
   * - seg
     - 100.0% (190 of 190)
     - 97.9% (47 of 48)
   * - ibuf
     - 100.0% (291 of 291)
     - 99.2% (128 of 129)
   * - icred
     - 100.0% (565 of 565)
     - 99.6% (268 of 269)
   * - ltx
     - 99.8% (597 of 598)
     - 99.2% (255 of 257)
   * - lrx
     - 99.5% (363 of 365)
     - 99.3% (142 of 143)
   * - rob
     - 100.0% (737 of 737)
     - 96.6% (288 of 298)
   * - egrant
     - 99.6% (724 of 727)
     - 96.2% (303 of 315)
   * - pwr_csr
     - 100.0% (290 of 290)
     - 99.3% (139 of 140)
   * - common wrappers and macro models
     - 100.0% (35 of 35)
     - 100.0% (19 of 19)
   * - all RTL
     - 99.8% (3,792 of 3,798)
     - 98.2% (1,589 of 1,618)

Both figures meet the 90% target. Note that Verilator's line points sit on
procedural blocks and their branches, so continuous assignments are counted
only through the arms of their conditional operators, and a point that is
reached is not necessarily checked. Toggle and expression coverage and the
cover points of the test plan are not measured.

Uncovered points
----------------

Most of the 29 branches that no run takes are the hold arm of a register
whose clock gate opens on exactly the condition that loads it (for example
``free_q`` in ``lfa_egrant``, ``vs1_q`` in ``lfa_egrant_vs`` and the queue
flops of ``lfa_rob_out``), or the default arm of a state machine whose
states are all named (``lfa_lrx_frame``, ``lfa_egrant_restart``). No test
can reach these. They are listed, not excluded. The points that a test
should reach are these:

* The register file of the source cap queue (``lfa_egrant_cap``). The
  queue never holds more than its two buffered entries, so the register file
  is never written or read. It needs ``SOURCE_CAP`` above 2 with three or
  more sources granted within one cap interval.
* A ``LINK_CREDIT`` whose limit is below the one held (``lfa_ltx_link_state``), so
  a stale credit limit is never dropped.
* A restart flush of a source that owns an egress class while the cut-short
  push towards egress is held off (``lfa_rob_flush``, state ``FL_OWN``).
* A class with an egress weight of 0 (``lfa_rob_arb``).
* An egress owner idle for long enough to saturate its idle counter
  (``lfa_rob_release``).
