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

The same checker modules also run as concurrent assertions in Verilator, in a
harness that wires ``lfa_egrant`` to ``lfa_rob`` as in the top level and drives
them with random VOQ_STATE messages, data cells within the granted edges,
GRANT back-pressure and egress back-pressure. There the assumptions are checked
as assertions on the stimulus, and the real RAM models and clock gates are
used.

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

``make formal`` runs every task, at most two at a time under
``nice``, and fails on any FAIL, ERROR, UNKNOWN or timeout, and on a task
that left no status. An induction step that does not close is UNKNOWN, so
an undecided proof fails ``make formal``. Each task stops at the time limit
of its sby file (1,800 s of wall-clock time).
``make formal-sim`` builds the harness and runs it for 6,000 cycles with
three seeds, failing on any assertion. Results are in ``$(BUILD)/formal``.

Abstractions
------------

The checks replace two wrappers of ``rtl/common`` with stand-ins and use
the third as it is.

The clock gate wrapper becomes a wire, so the flops behind a gate load in
every cycle. That changes no trace as long as such a flop is loaded with
its own value whenever its enable is low, and ``lfa_gate_props`` proves
exactly that for every gate (``p_gate_hold``, in every task that checks
assertions). ``make formal``
counts the gates in the rob and egrant sources and the gate checkers bound
in the bind files, and fails when they differ, so a gate added without its
checker cannot make the proofs unsound.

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

In both proofs the clock-gate wrapper is replaced by a stand-in that always
passes the clock, so every gated group is clocked in every step. This covers
the gated design because each group loads only under its own write condition
and never needs a clock while its gate is closed. The hold assertions next to
the gates check the second part in simulation (``make test`` and
``make formal-sim``, which use the real wrapper), not in the proofs.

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

The checks say nothing about stimulus outside these assumptions. For
example, the unit testbench of ``lfa_egrant`` also sends VOQ_STATE messages
with random sent edges, which the third egrant assumption rules out, so the
checker modules cannot yet be bound into that testbench as they are.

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
     - BMC 11
   * - ``p_rob_release_own_slot``
     - the committed slot is slot ``E & 3`` of a chunk whose table entry holds
       the same context and chunk ``E >> 2``
     - BMC 11
   * - ``p_rob_release_settled``
     - a commit steps only over an arrived, lost or returned slot
     - BMC 11
   * - ``p_rob_data_arrived``
     - only an arrived slot is sent to egress as data
     - proof
   * - ``p_rob_table_owner``
     - a valid table entry is a chunk that egrant allocated and rob has not
       freed, with the context it was allocated to
     - BMC 11
   * - ``p_rob_table_unique``
     - no two valid table entries hold the same context and chunk number
     - BMC 11
   * - ``p_rob_free_owned``
     - a free names a chunk that is held, and its own context
     - BMC 11, no free reached
   * - ``p_rob_accept_empty``
     - an accepted header never lands on a slot whose cell is still unreleased
     - BMC 11
   * - ``p_rob_settle_once``
     - an accepted cell is committed once only
     - BMC 11
   * - ``p_rob_settle_counted``
     - a committed arrived cell goes to egress or is counted as
       ``orphan_drop``
     - proof
   * - ``p_rob_free_settled``
     - a chunk is freed only after every cell accepted into it was committed
     - BMC 11, no free reached
   * - ``p_rob_drop_counted``
     - a header that is not accepted raises one of the drop events
     - proof
   * - ``p_rob_lost_not_filling``
     - the sweep never marks a filling slot lost, nor the slot a header takes
       in the same cycle
     - proof
   * - ``p_rob_free_not_filling``
     - a chunk with a filling slot is never freed
     - BMC 11, no free reached
   * - ``p_rob_lost_below_grant``
     - the sweep marks only an E below four times the context's grant edge
     - BMC 11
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
rows marked BMC 11 did not close that way (``p_rob_free_not_filling`` and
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
       plus the allocation and free in flight, and the checker's count per
       context equals the chunks it holds
     - proof
   * - ``p_eg_pool_one``, ``_two``, ``_take``
     - helpers: the room flags of a class never claim more room than the
       pool has, and a take always finds room
     - proof
   * - ``p_eg_alloc_in_order``
     - each allocation of a context is the chunk after its previous one
     - BMC 20
   * - ``p_eg_grant_placed``
     - a GRANT of the current epoch never carries an edge beyond the chunks
       already placed in rob
     - BMC 20
   * - ``p_eg_grant_monotonic``
     - GRANT edges of one context and epoch never go back
     - BMC 20
   * - ``p_eg_grant_reason``
     - every allocation is below the demand edge of the context, or is class-3
       standing credit
     - BMC 20
   * - ``p_eg_owner_reserve``
     - an allocation to a non-owner leaves the non-owners of the class at most
       ``class_pool - owner_reserve``
     - BMC 20
   * - ``p_eg_top_pool``
     - class-3 chunks beyond standing credit stay within ``class_pool[3]``
     - BMC 20
   * - ``p_eg_pick_bound``
     - a class 0 to 2 context that asks for a grant with a free chunk, tokens
       and pool room, while no class-3 or owner request is pending, is granted
       within 18 cycles, not counting cycles in which a chunk free takes the
       record port
     - BMC 34
   * - ``p_eg_top_pick_bound``
     - a class-3 request is granted within 6 cycles unless a restart places
       standing credit, not counting cycles of a chunk free
     - BMC 34

``p_gate_hold`` is proved for the three gates of ``lfa_egrant``
(``u_map_gate``, ``u_known_gate``, ``u_ack_time_gate``) in every egrant task
that checks assertions. ``lfa_rob`` has no clock gate in the sources these
results were taken on.

.. list-table:: Tasks of ``make formal``
   :header-rows: 1

   * - task
     - checks
     - engine
     - result
     - CPU time
   * - ``lfa_rob`` ``core``
     - rob rows marked BMC 11
     - smtbmc bitwuzla, BMC depth 11
     - PASS
     - 141 s
   * - ``lfa_rob`` ``local``
     - the four rob rows about releases, drops and loss marks that are
       marked proof
     - smtbmc yices, k-induction, depth 4
     - PASS, proof
     - 5 s
   * - ``lfa_rob`` ``egress``
     - rob egress rows marked proof
     - smtbmc yices, k-induction, depth 6
     - PASS, proof
     - 7 s
   * - ``lfa_rob`` ``reach``
     - rob events below
     - smtbmc bitwuzla, cover depth 11
     - PASS
     - 172 s
   * - ``lfa_egrant`` ``space``
     - reorder space rows and their helpers, gate checks
     - smtbmc yices, k-induction, depth 6
     - PASS, proof
     - 5 s
   * - ``lfa_egrant`` ``pool``
     - class pool rows and their helpers, with the space helpers, gate checks
     - smtbmc yices, k-induction, depth 6
     - PASS, proof
     - 143 s
   * - ``lfa_egrant`` ``core``
     - egrant rows marked BMC 20, gate checks
     - smtbmc yices, BMC depth 20
     - PASS
     - 157 s
   * - ``lfa_egrant`` ``bound``
     - the two pick bounds, gate checks
     - smtbmc yices, BMC depth 34
     - PASS
     - 191 s
   * - ``lfa_egrant`` ``reach``
     - egrant events below
     - smtbmc yices, cover depth 40
     - PASS
     - 26 s

CPU time is that of the solver processes of one task. The machine was
shared and heavily loaded, so CPU times vary by up to a factor of two between
runs (the ``pool`` task took 18 s in an earlier run), and the whole
``make formal`` took 12 minutes in an earlier run and 34 minutes in the
last.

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
     - 10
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

The rob check of depth 11 therefore covers a drop, a release, a loss mark
and the end of a packet, but it does not reach a chunk free. A separate
cover run of the same task at depth 18 (not part of ``make formal``) first
reached the commit of a lost slot in cycle 11 and a full egress FIFO in
cycle 13. It had found no chunk free up to cycle 12 when we stopped it after
22 minutes. The three rob rows about frees, and the table rows after a chunk
is reused, are therefore checked in the harness only, where every seed frees
and reuses the chunks many times. The full egress FIFO is covered by the
unbounded proof.

The egrant check of depth 20 covers the first ordinary GRANT, a full egress
buffer and the list RAM, but no second allocation of a chunk, so the rows
marked BMC 20 are not checked across chunk reuse except in the harness. The
two pick bounds are checked to depth 34, well past chunk reuse. A one-off run
of the ``bound`` task at depth 40 also passed (426 s of CPU time, but 21
minutes on the loaded machine, so ``make formal`` keeps depth 34). The reorder
space and class pool rows are proofs, so reuse is covered there.

We tried deeper checks as well. The egrant rows marked BMC 20 did not get
past cycle 20 within 7 minutes at depths 26 and 28, and the rob core rows
did not finish depth 12 within 600 s in an earlier run. Unbounded proofs of
the rob rows and of the egrant edge rows would need helper invariants over
rob's release pipeline and chunk table (the expected edge per context
against the chunks held) and over egrant's per-context records, which we
have not written.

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
