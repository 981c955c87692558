Formal checks of the reorder buffer and egress grant
====================================================

We check ``lfa_rob`` and ``lfa_egrant`` with SymbiYosys on the proof-size
build (``LFA_TINY``: 2 nodes so 8 contexts, 4 egress chunks so 16 slots,
16-byte beats). Each unit has its own checker module (``lfa_rob_props``,
``lfa_egrant_props``) that is bound into it, and a few smaller checkers sit
next to the state they describe (``lfa_rob_out_props`` in the rob egress
FIFO, one ``lfa_gate_props`` per clock gate). A checker reads the unit's
ports and a few named internal registers, keeps its own shadow state (chunk
owners, grant edges, cells accepted and not yet released) and states every
property as one expression. The free inputs are constrained by assumptions
that stand for the neighbouring units' side of the contracts in the unit
interfaces page and the interface specification.

The same checker modules also run as concurrent assertions in Verilator. They
are bound into the unit testbenches of ``lfa_rob`` and ``lfa_egrant`` and into
the top-level testbench (both builds), so they run in ``make test``, and into a
small harness (``make formal-sim``) that wires ``lfa_egrant`` to ``lfa_rob`` as
in the top level and drives them with random VOQ_STATE messages, data cells
within the granted edges, GRANT back-pressure and egress back-pressure. In
simulation the assumptions are checked as assertions on the stimulus, and the
real RAM models and clock gates are used.

Two kinds of result appear below. A proof holds in every reachable state.
We get it by k-induction (smtbmc ``prove`` mode): the base case checks the
first k cycles from reset, and the induction step shows that k cycles in a
row that satisfy every assertion are always followed by one more. Helper
assertions (invariants of the design that hold in every reachable state)
are added so that the step goes through, and they are proved along with the
property. A bounded check (BMC) covers every trace of the stated number of
cycles from reset, reset cycles included, and says nothing beyond it.

Running
-------

``make formal`` runs every task, as many at a time as ``LFA_JOBS`` allows
(the core count by default), under ``nice``. It fails on any FAIL, ERROR,
UNKNOWN or TIMEOUT status and on a task that left no status. An induction
step that does not close is UNKNOWN, so an undecided proof fails
``make formal``. Each task stops at the timeout of its sby file (600 s of
wall-clock time), and a task still running 1,200 s after its start is killed
and fails, so a stuck solver cannot hang CI. Each task prints one line with
its status, its mode and depth (a bounded check says that nothing beyond
its depth is proved), and its wall-clock and CPU seconds. After the tasks it
runs the gate check described below. ``make formal-sim`` builds the harness
and runs it for 6,000 cycles with three seeds, failing on any assertion.
Results are in ``$(BUILD)/formal``.

``make formal-deep`` runs the three bounded checks deeper,
outside CI, from a copy of each sby file in which only the task's depth and
the timeout (5,400 s) differ. Its tasks and depths are listed in
``formal/formal.mk`` and its results below.

Abstractions
------------

The checks replace two wrappers of ``rtl/common`` with stand-ins and use
the third as it is.

The clock gate wrapper becomes a wire, so the flops behind a gate load in
every cycle. That changes no trace as long as every group of flops behind a
gate would load its own value whenever the gate's enable is low. Each of the
35 gates (18 in ``lfa_rob``, 17 in ``lfa_egrant``) therefore has a hold check
bound next to it and named after it (``u_state_gate_props`` for
``u_state_gate``), which reads the gate's own enable (``u_state_gate.en_i``):

* ``lfa_gate_props`` checks ``en || d == q`` where the group has next-value
  signals (``state_d`` and ``state_q``, for example).
* ``lfa_gate_stable_props`` is used where the flops are written inside an
  ``if`` and have no next-value signal. In the proofs, where the flops load in
  every cycle, it checks that a cycle with the enable low leaves the group as
  it was. With the real wrapper in simulation it can only check that the
  wrapper holds the flops.

The ``gates`` task of each unit proves every hold check by k-induction
(depth 4) under the same assumptions as the other tasks, and the other tasks
leave the hold checks out. The gate of the egrant source cap queue needs eight
helper invariants for its induction (``lfa_gate_helper_props``: the entry
count equals the entries in the head buffer, the read in flight and the list
RAM, each capped node is queued once, and at the proof size the list RAM stays
empty), which the same task proves.

The forwarding registers of ``lfa_rob_check`` and ``lfa_rob_edge`` are
checked on what a read can see. With their valid bits low the proof model
loads a new payload into them, which the real gate prevents, so their hold
check compares each register with its payload zeroed while its valid bit is
low. Every read of these payloads is qualified by the valid bit (seven read
sites, found by reading the sources, not proved).

After the tasks, ``make formal`` reads the status database of each ``gates``
task and fails unless the task ran in prove mode, passed, and proved a hold
check for every ``lfa_clk_gate`` instance in the rob and egrant sources
(matched by instance name). It also reads the elaborated model of each
``gates`` task and fails when the model holds a gate, found by its
hierarchical path, that has no proved hold check at the same path. A gate
added without its check therefore fails ``make formal``, wherever it sits.

The RAM wrappers gate the clock of every macro row (see "Power", section "RAM
clocks"). These gates lie outside the proofs. The single-port wrapper is
replaced by the stand-in below, and at the proof size every register file
stays in flops on the free-running clock, where the wrapper has no gate. The
macro models are not read into the proofs, so a table that grew into the macro
branch would stop the proof at elaboration instead of entering it with an
unchecked gate. The ``gates`` tasks of rob and egrant find 18 and 17 gates in
their models, the same as in the sources.

The single-port RAM behind the egress cell memory becomes a stand-in whose
read data is free in every cycle. That covers any contents the macros could
hold, so the egress data-hold property is proved with the payload included,
and no other check reads the payload.

The register-file wrapper is the product's own. At the proof size every
table is below 32 entries, so the wrapper keeps it in flops, and those flops
have no reset. The solver therefore starts every table from arbitrary
contents: in rob the expected edges, arrival evidence, used bytes, slot
descriptors, sent edges and sweep stamps, in egrant the context records,
demand edges, rate caps, owner counts, free list, GRANT queue edges and
VOQ_STATE records. The design is meant never to read these contents before
writing them (a per-entry cleared flag or a counter that reset sets stands in
front of each table), and every check passes with them left free, so no
check result rests on a zero start.

The rob checks leave out the restart flush: ``flush_valid_i`` stays low and
every peer is synchronised. The harness does run the restart of both peers
after reset.

Assumptions
-----------

.. list-table::
   :header-rows: 1

   * - unit
     - assumption
   * - both
     - one reset at the start, registers static
   * - rob
     - each lrx stream holds valid and payload until ready, starts a cell with
       ``rxs_sop`` and ends it with ``rxs_eop`` after ``ceil((len_m1 + 1) / 16)``
       beats
   * - rob
     - every allocation takes a physical chunk that is not held, chunk numbers
       of a context are allocated as 0, 1, 2 and so on
   * - rob
     - a sent edge is never above four times the grant edge and never moves
       back, and a returned range ``[skip, sent)`` spans at most one chunk
   * - rob
     - egress weights are not zero
   * - egrant
     - class pools, owner reserve and standing credit follow the software
       rule (sum of pools plus standing credit of enabled peers is at most
       ``ROB_CHUNKS``, reserve at most each pool)
   * - egrant
     - a VOQ_STATE is held until taken, its demand is at most 16 cells above
       its sent edge, and its sent edge is within 1,024 cells below four times
       the last allocated edge
   * - egrant
     - rob frees only chunks that were allocated, naming their own context, and
       pulses ``flush_done`` only after freeing every chunk of the flushed source
   * - egrant
     - rob passes a chunk only of a context that holds one (or is allocated
       one in the same cycle), and frees a chunk only after or with its pass

The checks say nothing about stimulus outside these assumptions. In the
proofs the registers are also static (``m_cfg_static``). The testbenches
rewrite registers between phases as software does, and every property is
checked across those writes.

Results
-------

Each row is one property of a checker. The result is "proof" for an
unbounded proof, "BMC n" for a bounded check of depth n, and "harness" where
the property runs in ``make formal-sim`` only. Every property also runs in the
harness.

.. list-table:: ``lfa_rob``
   :header-rows: 1

   * - property
     - meaning
     - result
   * - ``p_rob_expected_steps``
     - every commit is of the context's next number, counted by the checker
       from zero over the context's earlier commits
     - BMC 10
   * - ``p_rob_release_own_slot``
     - the committed slot is slot ``E & 3`` of a chunk whose table entry holds
       the same context and chunk ``E >> 2``
     - BMC 10
   * - ``p_rob_release_settled``
     - a commit steps only over an arrived, lost or returned slot
     - BMC 10
   * - ``p_rob_data_arrived``
     - only an arrived slot is sent to egress as data
     - proof
   * - ``p_rob_table_owner``
     - a valid table entry is a chunk that egrant allocated and rob has not
       freed, with the context it was allocated to
     - BMC 10
   * - ``p_rob_table_unique``
     - no two valid table entries hold the same context and chunk number
     - BMC 10
   * - ``p_rob_free_owned``
     - a free names a chunk that is held, and its own context
     - BMC 10, no free reached
   * - ``p_rob_accept_empty``
     - an accepted header never lands on a slot whose cell is still unreleased
     - BMC 10
   * - ``p_rob_settle_once``
     - an accepted cell is committed once only
     - BMC 10
   * - ``p_rob_settle_counted``
     - a committed arrived cell goes to egress or is counted as
       ``orphan_drop``
     - proof
   * - ``p_rob_free_settled``
     - a chunk is freed only after every cell accepted into it was committed
     - BMC 10, no free reached
   * - ``p_rob_drop_counted``
     - a header that is not accepted raises one of the drop events
     - proof
   * - ``p_rob_lost_not_filling``
     - the sweep never marks a filling slot lost, nor the slot a header takes
       in the same cycle
     - proof
   * - ``p_rob_free_not_filling``
     - a chunk with a filling slot is never freed
     - BMC 10, no free reached
   * - ``p_rob_lost_below_grant``
     - the sweep marks only an E below four times the context's grant edge
     - BMC 10
   * - ``p_rob_egress_hold``
     - while ``m_axis_tvalid`` is high and ``m_axis_tready`` low, valid,
       keep, last, id, dest and user hold
     - proof
   * - ``p_rob_egress_data_hold``
     - the same for ``m_axis_tdata``, with free cell-memory read data
     - proof
   * - ``p_rob_egress_fifo_room``
     - helper: the beats in the egress FIFO plus the beat being read from
       the cell memory never exceed the FIFO's four entries
     - proof
   * - ``p_rob_egress_fifo_pointers``
     - helper: the FIFO write pointer is the read pointer plus the count
     - proof
   * - ``p_rob_release_bound``
     - a context whose next cell has settled, that may use its class, with
       egress ready and no other class-3 context ready, commits within 160
       cycles
     - harness

Four of the rob rows (``p_rob_data_arrived``, ``p_rob_settle_counted``,
``p_rob_drop_counted`` and ``p_rob_lost_not_filling``) follow from a few
cycles of the design and close by k-induction without helpers. The other
rows marked BMC 10 did not close that way (``p_rob_free_not_filling`` and
``p_rob_release_settled`` were still open after 5 minutes at depth 10).

The two egress helpers are what the hold needs. While the head beat is
shown and not taken, the count stays at least one, so the only write that
could reach the head entry is one into a full FIFO, and the room invariant
rules that out.

.. list-table:: ``lfa_egrant``
   :header-rows: 1

   * - property
     - meaning
     - result
   * - ``p_eg_alloc_free_chunk``
     - a chunk is allocated only when it is not held
     - proof
   * - ``p_eg_outstanding``
     - chunks allocated minus chunks freed never exceed ``ROB_CHUNKS``, so
       outstanding grants never exceed the reorder space
     - proof
   * - ``p_eg_class_pool``
     - contexts of class 0 to 2 together hold at most ``class_pool``
     - proof
   * - ``p_eg_space_place``
     - helper, one per chunk: the chunk is in exactly one place, which is
       held by rob, in the allocation register, in the free register, or in
       the free list (never-used range from ``fresh_q``, two-entry buffer,
       list RAM read in flight, list RAM entries from head to tail)
     - proof
   * - ``p_eg_space_total``, ``p_eg_space_owned``
     - helpers: chunks held plus the free-list count plus the two registers
       equal ``ROB_CHUNKS``, and the held count equals the chunks marked held
     - proof
   * - ``p_eg_space_list``, ``_fresh``, ``_buffer``, ``_read``, ``_ahead``,
       ``_ring``
     - helpers: the free-list count is the sum of its parts, each part is in
       range, the list RAM tail is head plus count, and whenever the RAM holds
       chunks the buffer and the read in flight hold two
     - proof
   * - ``p_eg_space_take``, ``_one``, ``_two``
     - helpers: a take finds the free list non-empty, and its one and two
       flags never claim more chunks than it holds
     - proof
   * - ``p_eg_pool_count``, ``p_eg_pool_held``
     - helpers: the class counter of the design equals the checker's count
       plus the allocation and pass in flight, and the checker's count of
       held chunks per context (allocations less passes) is at most the
       chunks it has in rob
     - proof
   * - ``p_eg_pool_one``, ``_two``, ``_take``
     - helpers: the room flags of a class never claim more room than the
       pool has, and a take always finds room. The flags follow
       ``CLASS_POOL`` a cycle late, so in the cycle after a pool changes
       they are exempt only while no context of the class is picked.
       Registers are static in the proof, so this case arises in simulation
       only, where software writes the pools while the block is disabled.
     - proof
   * - ``p_eg_alloc_in_order``
     - each allocation of a context is the chunk after its previous one
     - BMC 19
   * - ``p_eg_grant_placed``
     - a GRANT of the current epoch never carries an edge beyond the chunks
       already placed in rob
     - BMC 19
   * - ``p_eg_grant_monotonic``
     - GRANT edges of one context and epoch never go back
     - BMC 19
   * - ``p_eg_grant_reason``
     - every allocation is below the demand edge of the context, or is class-3
       standing credit
     - BMC 19
   * - ``p_eg_owner_reserve``
     - an allocation to a non-owner leaves the non-owners of the class at most
       ``class_pool - owner_reserve``, and at most ``class_pool - 1`` while
       the class has an owner
     - BMC 19
   * - ``p_eg_top_pool``
     - class-3 chunks beyond standing credit stay within ``class_pool[3]``,
       each context's chunks counted against the ``STANDING`` of the cycle
       in which it last held none
     - BMC 19
   * - ``p_eg_top_owner_reserve``
     - with ``STANDING`` 0, an allocation to a class 3 non-owner leaves the
       non-owners at most ``class_pool[3] - 1``
     - BMC 19
   * - ``p_eg_spare``
     - while the configuration comes within ``SPARE_SLACK`` of the buffer,
       an allocation other than a standing renewal or to a recent owner
       leaves ``SPARE_CHUNKS`` chunks free (1 and 2 in the proof size). A
       class 3 allocation is a renewal only once the context's ``G`` has
       reached ``STANDING`` since its restart, so the standing chunks of a
       restart are held to the rule
     - BMC 19
   * - ``p_eg_pick_bound``
     - a class 0 to 2 context that asks for a grant with a free chunk, tokens
       and pool room, while no class-3 or owner request is pending, is granted
       within 18 cycles, not counting cycles in which a chunk free takes the
       record port
     - BMC 26
   * - ``p_eg_top_pick_bound``
     - a class-3 request is granted within 6 cycles unless a restart places
       standing credit, not counting cycles of a chunk free
     - BMC 26

``p_gate_hold`` (one per gate, 18 in ``lfa_rob`` and 17 in ``lfa_egrant``)
and the eight cap-queue helpers (``p_gate_helper``) are proofs of the
``gates`` tasks.

.. list-table:: Tasks of ``make formal``
   :header-rows: 1

   * - task
     - checks
     - engine
     - result
   * - ``lfa_rob`` ``gates``
     - the 18 rob gate checks
     - smtbmc yices, k-induction, depth 4
     - PASS, proof (11 s)
   * - ``lfa_rob`` ``core``
     - rob rows marked BMC 10
     - smtbmc bitwuzla, BMC depth 10
     - PASS (44 s)
   * - ``lfa_rob`` ``local``
     - the four rob rows about releases, drops and loss marks that are
       marked proof
     - smtbmc yices, k-induction, depth 4
     - PASS, proof (6 s)
   * - ``lfa_rob`` ``egress``
     - rob egress rows marked proof
     - smtbmc yices, k-induction, depth 6
     - PASS, proof (6 s)
   * - ``lfa_rob`` ``reach``
     - rob events below, except the end of a packet
     - smtbmc bitwuzla, cover depth 10
     - PASS (71 s)
   * - ``lfa_egrant`` ``gates``
     - the 17 egrant gate checks and the cap-queue helpers
     - smtbmc yices, k-induction, depth 4
     - PASS, proof (5 s)
   * - ``lfa_egrant`` ``space``
     - reorder space rows and their helpers
     - smtbmc yices, k-induction, depth 6
     - PASS, proof (5 s)
   * - ``lfa_egrant`` ``pool``
     - class pool rows and their helpers, with the space helpers
     - smtbmc yices, k-induction, depth 6
     - PASS, proof (15 s)
   * - ``lfa_egrant`` ``core``
     - egrant rows marked BMC 19
     - smtbmc yices, BMC depth 19
     - PASS (17 s)
   * - ``lfa_egrant`` ``bound``
     - the two pick bounds
     - smtbmc yices, BMC depth 26
     - PASS (30 s)
   * - ``lfa_egrant`` ``reach``
     - egrant events below
     - smtbmc yices, cover depth 40
     - PASS (21 s)

Each task was run on its own on the present sources, one after another, with
the depths above, and passed. The times are CPU seconds per task (solver and
Yosys together) on the shared machine with its load near 35 on 8 cores, so
the eleven tasks take about 230 CPU seconds in all. A ``make formal`` run of
the five shortest tasks (both ``gates`` tasks, ``local``, ``egress`` and
``space``) passed with its gate check (18 gates and 18 proved hold checks in
rob, 17 and 17 in egrant). A run of the whole target at a load near 48, with
every task under ``nice``, stopped ``lfa_rob`` ``core`` and ``reach`` at their
600 s timeout, which fails the target, so the whole target has not passed
as one run on this machine.

What the bounds cover
---------------------

A bounded check says nothing about events that cannot happen within its
depth. The ``reach`` tasks find the first cycle (counted from 0, reset in
cycle 0) in which each event can happen, so we know which events a depth
covers.

.. list-table::
   :header-rows: 1

   * - unit
     - event
     - first cycle
   * - rob
     - a header is dropped (``c_rob_drop``)
     - 4
   * - rob
     - an arrived cell is committed to egress (``c_rob_release_data``)
     - 7
   * - rob
     - the sweep marks a slot lost (``c_rob_lost``)
     - 9
   * - rob
     - a last beat leaves on egress (``c_rob_out_last``)
     - 10, from an earlier run at depth 11
   * - egrant
     - every chunk is held (``c_eg_all_held``)
     - 16
   * - egrant
     - a freed chunk goes through the list RAM (``c_eg_list_ram``)
     - 17
   * - egrant
     - an ordinary GRANT is taken (``c_eg_grant``)
     - 18
   * - egrant
     - a chunk is allocated a second time (``c_eg_reuse``)
     - 20

The rob check of depth 10 therefore covers a drop, a release and a loss
mark, but not the end of a packet (cycle 10) and no chunk free. An earlier
cover run at depth 18 (not part of ``make formal``, on sources without the
clock gates) first reached the commit of a lost slot in cycle 11 and a full
egress FIFO in cycle 13, and found no chunk free up to cycle 12. The three rob
rows about frees, and the table rows after a chunk is reused, are therefore
checked in simulation only, where every seed frees and reuses the chunks many
times. The full egress FIFO is covered by the unbounded proof.

The egrant check of depth 19 covers the first ordinary GRANT, a full egress
buffer and the list RAM, but no second allocation of a chunk, so the rows
marked BMC 19 are not checked across chunk reuse except in simulation. The
two pick bounds are checked to depth 26, past the first chunk reuse. The
reorder space and class pool rows are proofs, so reuse is covered there.

Deeper checks run in ``make formal-deep``, outside CI. Each solver step
costs more than the one before, so one or two cycles of depth cost several
times the whole CI task. The figures below are CPU seconds of single runs on
the shared machine with its load between 35 and 50 on 8 cores.

.. list-table::
   :header-rows: 1

   * - task
     - CI depth, CPU time
     - deeper run
   * - ``lfa_rob`` ``core``
     - 10, 44 s
     - depth 12 passed in 341 s (steps 10 and 11 alone took about 300 s)
   * - ``lfa_egrant`` ``bound``
     - 26, 30 s
     - depth 32 passed in 320 s
   * - ``lfa_egrant`` ``core``
     - 19, 17 s
     - a run at depth 24 had checked steps 0 to 20 without a failure when
       it was stopped after 16 minutes, so ``make formal-deep`` uses depth
       21, which has not been run as its own task

Depth 12 of the rob check still ends before the first chunk free (after
cycle 12), so the rows about frees keep resting on simulation. Unbounded
proofs of the rob rows and of the egrant edge rows would need helper
invariants over rob's release pipeline and chunk table (the expected edge per
context against the chunks held) and over egrant's per-context records,
which we have not written.

Checkers in the testbenches
---------------------------

The unit testbenches of ``lfa_rob`` and ``lfa_egrant`` bind the checkers of
their unit, and the top-level testbench binds both units' checkers into every
adapter, through the file lists next to the testbenches and the one in
``formal``. Every gate check runs there as well. A few things differ from the
proofs:

* The proof-only assumptions (one reset at the start, static registers, no
  restart flush and every peer synchronised in rob) are not checked. The rob
  checker follows a restart flush instead: it starts the flushed context from
  zero and forgets the cells that the flush drops, which the proofs never
  reach.
* A VOQ_STATE of the old epoch can reach egrant after a restart, with edges
  far from the new grant edge, and the egrant unit testbench sends edges
  anywhere in the sequence space. Both testbenches therefore compile the
  checker with ``LFA_TB_ANY_VS_EDGE``, which leaves out ``m_vs_demand`` and
  ``m_vs_sent``.
* The egrant unit testbench also sets every class pool to the whole buffer in
  one phase, and its rob model can free chunks outside the rob contract. It
  compiles the checker with ``LFA_TB_EGRANT_UNIT`` as well, which leaves out
  ``m_cfg_pools`` and ``m_free_owned`` and the checks that count chunks held,
  since those counts rest on ``m_free_owned``: ``p_eg_alloc_free_chunk``,
  ``p_eg_outstanding``, ``p_eg_space_total``, ``p_eg_space_owned``,
  ``p_eg_pool_count``, ``p_eg_pool_held``, ``p_eg_grant_reason``,
  ``p_eg_class_pool``, ``p_eg_owner_reserve``, ``p_eg_top_pool``,
  ``p_eg_top_owner_reserve`` and ``p_eg_spare``. Its reference model checks
  the pools, the owner reserves and the spare itself.
* The rob unit testbench races an edge ahead of the allocation it covers, so
  it compiles the checker with ``LFA_TB_ROB_UNIT``, which leaves out
  ``m_edge_granted``.
* Software may break the register rules that the proofs assume
  (``m_weights`` in rob, ``m_cfg_pools`` and ``m_cfg_reserve`` in egrant),
  and a set of register writes can pass through a broken rule on the way to
  a legal one. In simulation a broken rule turns off only the properties
  that rest on it, and only in the cycles in which it is broken:
  ``p_rob_release_bound`` rests on ``m_weights``, ``p_eg_owner_reserve`` on
  ``m_cfg_reserve``, and ``p_eg_pick_bound`` and ``p_eg_top_pick_bound`` on
  both egrant rules. The wait counters of the bounds start again from zero
  once the rule holds. The checker prints every change of a rule, and a
  rule still broken when the run ends fails it with an error.

We found these sets by running the testbenches, not by proofs without the
rules, so a property left on may still rest on a rule left out; none has
failed there.

Two checks depend on the size. ``p_eg_space_place`` reads the free-list RAM
by name, which only the proof size keeps in flops, so it runs in the harness
only. ``p_rob_table_unique`` and ``p_eg_pool_held`` grow with the square of
the chunks and run only up to 32 chunks (the small build, the harness and the
proofs). The pick-bound counters are sized from their bounds (514 cycles for
a class 0 to 2 context and 130 for a class-3 source in the large build).

The checkers cost little simulation time. On the shared machine, with the
runners of ``make test-unit`` and ``make test-top`` and ``LFA_JOBS=2``, the
large-build unit tests took 22 s of CPU time per seed for ``lfa_egrant`` with
the checkers (28 s without), and four top-level tests (``smoke``, ``single_cell``,
``mixed_classes``, ``reset_mid``) took 42 s together on the large build (33 s
without) and 13 s on the small build (11 s without). The large-build rob unit test took 36 s and 32 s for its two
seeds (37 s and 32 s without), and 49 s and 53 s while the pairwise table
check still ran at that size.

Harness results
---------------

Each seed runs 6,000 cycles after reset. Both peers restart first, then the
sources send cells of classes 0, 1 and 3 within their grants on the two write
streams, so cells of one context arrive out of order. The harness enables
both peers with one chunk of standing credit, sets ``class_pool`` to 1, 1, 0
and 0 for classes 0 to 3 (the tiny build has only four chunks) and uses short
timers (``loss_timeout`` 96, ``resync_period`` 64, ``guard_time`` 32,
``drain_time`` 4 cycles). The figures are from ``make formal-sim``.

.. list-table::
   :header-rows: 1

   * - seed
     - cells sent
     - packets out
     - result
   * - 1
     - 272
     - 106
     - PASS
   * - 2
     - 283
     - 111
     - PASS
   * - 3
     - 287
     - 106
     - PASS
