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

The present target has not yet been run end to end over every unit run and
the whole CI list. One partial run of its merge and report, on the data of
five top-level tests of the large build (``smoke``, ``registers``,
``mixed_classes``, ``link_spread`` and ``link_drop``), gave 97.3% of lines
(3,791 of 3,898) and 95.0% of branches (1,550 of 1,631) for the large build,
and hit 52 of the 74 cover points. Which cover points the whole suite leaves
unhit is therefore not known yet, and ``make coverage`` fails on each of
them until a test reaches it.

The table below comes from the earlier version of the target, which merged
both builds into one figure: the 24 unit testbench runs and the 67 runs of
the CI list of that time. Every run passed except the three known issues
(``csr_map`` on both builds and ``throughput4``), which wrote no data.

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
reached is not necessarily checked. Toggle and expression coverage are not
measured.

Uncovered points
----------------

Most of the 29 branches that no run takes are the hold arm of a register
whose clock gate opens on exactly the condition that loads it (for example
``free_q`` in ``lfa_egrant``, ``vs1_q`` in ``lfa_egrant_vs`` and the queue
flops of ``lfa_rob_out``), or the default arm of a state machine whose
states are all named (``lfa_lrx_frame``, ``lfa_egrant_restart``). No test
can reach these. They are listed, not excluded. The points that a test
should reach are these:

* A ``LINK_CREDIT`` whose limit is below the one held (``lfa_ltx_link_state``), so
  a stale credit limit is never dropped.
* A restart flush of a source that owns an egress class while the cut-short
  push towards egress is held off (``lfa_rob_flush``, state ``FL_OWN``).
* A class with an egress weight of 0 (``lfa_rob_arb``).
* An egress owner idle for long enough to saturate its idle counter
  (``lfa_rob_release``).
