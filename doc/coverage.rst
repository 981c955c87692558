Code coverage
=============

We measure line and branch coverage of the RTL with Verilator's
``--coverage-line`` instrumentation, and count the cover points of the test
plan (the ``LFA_COVER`` macro in ``rtl/include``, which expands to a
``cover property``) with ``--coverage-user``. Every testbench that
``make test`` builds carries both, and every run writes its own data file
next to its log (``seed1.log.dat`` for a unit testbench,
``<test>-<seed>.log.dat`` for a top-level test). ``make coverage`` then only
merges and reports those files with ``verilator_coverage``. It runs the
unit testbenches and the CI list itself only when no data file from a run of
the present tree exists, which it decides from the copy of the tree in each
build folder and from the file times (a data file counts only when it is
newer than the executable that wrote it). The long list is left out to keep
the run time down, so its runs are not part of the figures.

Counting
--------

A line is a source line of an RTL file that Verilator gives a coverage
point, and it is hit when its count is above zero. A branch is every point
that is not a plain block: the taken and not-taken arm of an ``if``, each
``else if`` arm, each case item, and both arms of a conditional operator.
The same point in several instances counts once and is hit when any of them
hit it. The two builds are merged and counted apart, so the large build
gets its figures from the unit testbenches of the large build and the
large and large4 top-level builds, and the small build from the rest. The
small-build testbenches of ``lfa_rob`` and ``lfa_ibuf`` run only in
``make test-long``, so they are not part of the small-build figures.
Assertions carry no line or branch points, but the simulation-only logic
that some assertions read (for example the chunk ownership bitmap of
``lfa_egrant_pool``) is counted like the rest. Nothing is excluded, so no
exclusion needs a reason.

A cover point is named by its file and label (``rtl/seg/lfa_seg.sv:admit_drop``),
and its count is summed over every instance, run and build. Every
``LFA_COVER`` in the RTL sources must appear in the data and be hit at least
once, unless it is excluded in ``dv/cover_misses.list`` with the reason
that no stimulus can reach it. A point that the tests merely miss is not
excluded, and it fails the target until a test reaches it.

The target is 90% of lines and 90% of branches in each build.
``make coverage`` fails when a run of the present tree left no data file,
when a unit has no points, when either figure of either build is under the
target, when a line of the data or of its lcov export does not parse, and
when a cover point has no data or is never hit without being excluded. A
run of the known-issues list (the same test, build and seed) that fails
writes no data, because Verilator writes its data only at a normal finish,
and the target then reports it and leaves it out of the figure.

Results are in ``$(BUILD)/coverage``: ``large-per-unit.txt``,
``small-per-unit.txt`` and the per-file reports hold the figures,
``large-uncovered.txt`` and ``small-uncovered.txt`` list every line and
branch that no run reached, and ``cover-points.txt`` the count of every
cover point.

Results
-------

The figures below come from a fresh-clone ``.ci/run``, the data of every
unit testbench run and of every top-level run of the CI list that passed.
The one listed known issue of that run (``throughput4``) wrote no data.
Every one of the 105 cover points was hit.

.. list-table::
   :header-rows: 1

   * - unit
     - lines, large build
     - branches, large build
     - lines, small build
     - branches, small build
   * - seg
     - 100.0% (195 of 195)
     - 97.9% (47 of 48)
     - 100.0% (195 of 195)
     - 97.9% (47 of 48)
   * - ibuf
     - 99.7% (396 of 397)
     - 98.7% (147 of 149)
     - 98.5% (391 of 397)
     - 98.0% (146 of 149)
   * - icred
     - 100.0% (699 of 699)
     - 99.7% (300 of 301)
     - 100.0% (699 of 699)
     - 99.7% (300 of 301)
   * - ltx
     - 99.9% (698 of 699)
     - 99.3% (300 of 302)
     - 99.7% (697 of 699)
     - 99.3% (300 of 302)
   * - lrx
     - 99.6% (467 of 469)
     - 99.5% (192 of 193)
     - 99.4% (466 of 469)
     - 99.5% (192 of 193)
   * - rob
     - 100.0% (823 of 823)
     - 97.6% (326 of 334)
     - 99.5% (787 of 791)
     - 97.0% (320 of 330)
   * - egrant
     - 99.9% (816 of 817)
     - 97.0% (324 of 334)
     - 99.9% (816 of 817)
     - 97.0% (324 of 334)
   * - pwr_csr
     - 100.0% (341 of 341)
     - 99.4% (164 of 165)
     - 100.0% (341 of 341)
     - 99.4% (164 of 165)
   * - common wrappers
     - 100.0% (25 of 25)
     - 100.0% (16 of 16)
     - 100.0% (25 of 25)
     - 100.0% (16 of 16)
   * - macro models
     - 75.0% (12 of 16)
     - 57.1% (4 of 7)
     - 75.0% (12 of 16)
     - 57.1% (4 of 7)
   * - all RTL
     - 99.8% (4,472 of 4,481)
     - 98.4% (1,820 of 1,849)
     - 99.6% (4,429 of 4,449)
     - 98.3% (1,813 of 1,845)

Both builds meet the 90% target. Note that Verilator's line points sit on
procedural blocks and their branches, so continuous assignments are counted
only through the arms of their conditional operators, and a point that is
reached is not necessarily checked. Toggle and expression coverage are not
measured.

Uncovered points
----------------

Most of the branches that no run takes (29 in the large build, 32 in the
small one) are the hold arm of a register
whose clock gate opens on exactly the condition that loads it (for example
``free_q`` in ``lfa_egrant``, ``vs1_q`` in ``lfa_egrant_vs`` and the queue
flops of ``lfa_rob_out``), or the default arm of a state machine whose
states are all named (``lfa_lrx_frame``, ``lfa_egrant_restart``). No test
can reach these. They are listed, not excluded. The points below, which a
test should reach, were found unreached on an earlier tree and have not been
checked against the present run:

* A ``LINK_CREDIT`` whose limit is below the one held (``lfa_ltx_link_state``), so
  a stale credit limit is never dropped.
* A restart flush of a source that owns an egress class while the cut-short
  push towards egress is held off (``lfa_rob_flush``, state ``FL_OWN``).
* A class with an egress weight of 0 (``lfa_rob_arb``).
* An egress owner idle for long enough to saturate its idle counter
  (``lfa_rob_release``).
