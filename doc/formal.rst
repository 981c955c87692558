Formal checks of the reorder buffer and egress grant
====================================================

We check ``lfa_rob`` and ``lfa_egrant`` with SymbiYosys on the proof-size
build (``LFA_TINY``: 2 nodes so 8 contexts, 4 egress chunks so 16 slots,
16-byte beats). Each unit has its own checker module (``lfa_rob_props``,
``lfa_egrant_props``) that is bound into it. A checker reads the unit's ports
and a few named internal registers, keeps its own shadow state (chunk owners,
grant edges, cells accepted and not yet released) and states every property as
one expression. The free inputs are constrained by assumptions that stand for
the neighbouring units' side of the contracts in the unit interfaces page and
the interface specification.

The same checker modules also run as concurrent assertions in Verilator, in a
harness that wires ``lfa_egrant`` to ``lfa_rob`` as in the top level and drives
them with random VOQ_STATE messages, data cells within the granted edges,
GRANT back-pressure and egress back-pressure. There the assumptions are checked
as assertions on the stimulus.

Running
-------

``make formal`` runs every proof task, at most two at a time under
``nice``, and fails on any FAIL, ERROR, UNKNOWN or timeout (each task stops
at the time limit of its sby file, 600 s for the ``lfa_rob`` tasks).
``make formal-sim`` builds the harness and runs it for 6,000 cycles with
three seeds, failing on any assertion. Results are in ``$(BUILD)/formal``.

Abstractions
------------

The payload is not part of the proofs. The single-port RAM wrapper behind the
egress cell memory is replaced by a stand-in that reads zero, and the lrx
write data is tied to zero, so the egress data-hold property is checked in the
harness only (where the real RAM model is used). In the rob proofs the register-file
wrapper is replaced by a stand-in with the same ports and timing whose
contents start at zero. The design does not rely on that (each of its
per-context tables has a cleared flag per entry that reset sets), but the
solver then does not have to carry every table's power-up contents through
the trace. The unit testbench starts every table from random contents, so
the cleared flags are checked there. The rob proofs also leave out
the restart flush: ``flush_valid_i`` stays low and every peer is synchronised.
The harness does run the restart of both peers after reset.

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

Results
-------

Each row is one property of a checker. A bounded check (BMC) covers every
trace of the stated number of cycles from reset, which includes the reset
cycles. A proof holds for every reachable state. The run time is that of the
whole task on one core.

.. list-table:: ``lfa_rob``
   :header-rows: 1

   * - property
     - meaning
     - proof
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
     - BMC 11
   * - ``p_rob_table_owner``
     - a valid table entry is a chunk that egrant allocated and rob has not
       freed, with the context it was allocated to
     - BMC 11
   * - ``p_rob_table_unique``
     - no two valid table entries hold the same context and chunk number
     - BMC 11
   * - ``p_rob_free_owned``
     - a free names a chunk that is held, and its own context
     - BMC 11
   * - ``p_rob_accept_empty``
     - an accepted header never lands on a slot whose cell is still unreleased
     - BMC 11
   * - ``p_rob_settle_once``
     - an accepted cell is committed once only
     - BMC 11
   * - ``p_rob_settle_counted``
     - a committed arrived cell goes to egress or is counted as
       ``orphan_drop``
     - BMC 11
   * - ``p_rob_free_settled``
     - a chunk is freed only after every cell accepted into it was committed
     - BMC 11
   * - ``p_rob_drop_counted``
     - a header that is not accepted raises one of the drop events
     - BMC 11
   * - ``p_rob_lost_not_filling``
     - the sweep never marks a filling slot lost, nor the slot a header takes
       in the same cycle
     - BMC 11
   * - ``p_rob_free_not_filling``
     - a chunk with a filling slot is never freed
     - BMC 11
   * - ``p_rob_lost_below_grant``
     - the sweep marks only an E below four times the context's grant edge
     - BMC 11
   * - ``p_rob_egress_hold``
     - while ``m_axis_tvalid`` is high and ``m_axis_tready`` low, valid,
       keep, last, id, dest and user hold
     - open (abc pdr did not close in 600 s), harness
   * - ``p_rob_egress_data_hold``
     - the same for ``m_axis_tdata``
     - open with payload tied off (same task), checked with data in the
       harness
   * - ``p_rob_release_bound``
     - a context whose next cell has settled, that may use its class, with
       egress ready and no other class-3 context ready, commits within 160
       cycles
     - harness only

.. list-table:: ``lfa_egrant``
   :header-rows: 1

   * - property
     - meaning
     - proof
   * - ``p_eg_alloc_free_chunk``
     - a chunk is allocated only when it is not held
     - BMC 20
   * - ``p_eg_outstanding``
     - chunks allocated minus chunks freed never exceed ``ROB_CHUNKS``
     - BMC 20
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
   * - ``p_eg_class_pool``
     - contexts of class 0 to 2 together hold at most ``class_pool``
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
     - BMC 20, harness
   * - ``p_eg_top_pick_bound``
     - a class-3 request is granted within 6 cycles unless a restart places
       standing credit, not counting cycles of a chunk free
     - BMC 20, harness

.. list-table:: Task run times
   :header-rows: 1

   * - task
     - engine
     - result
     - time
   * - ``lfa_rob`` ``core``
     - smtbmc bitwuzla, depth 11
     - PASS
     - 110 s
   * - ``lfa_rob`` ``egress``
     - abc pdr
     - TIMEOUT, proof not closed
     - 600 s
   * - ``lfa_egrant`` ``core``
     - smtbmc yices, depth 20
     - PASS
     - 187 s

The ``egress`` task of rob did not finish inside its limit in the last run
of ``make formal``, so ``p_rob_egress_hold`` is open as a proof and stands
only as checked in the harness. The earlier rob design proved it in 77 s; the
restructured pipeline adds state to its cone (the expected-slot map and the
cleared flags feed the pushes into the egress queue). The core task passed
at depth 11; depth 12 did not finish in 600 s.

Unbounded proofs of the other groups did not close. With abc pdr, the rob
table group and the egrant groups for reorder space, GRANT edges and class
pools were each still open after 300 s, so they are not part of
``make formal``. The BMC depths are chosen to fit the time limit: a rob trace
of 11 cycles holds a short cell from header to release, but not a full 16-beat cell
followed by its chunk free, so the harness carries the longer cases.

Harness results
---------------

Each seed runs 6,000 cycles after reset. Both peers restart first, then the
sources send cells of classes 0, 1 and 3 within their grants on the two write
streams, so cells of one context arrive out of order. The harness enables
both peers with one chunk of standing credit, sets ``class_pool`` to 1, 1, 0
and 0 for classes 0 to 3 (the tiny build has only four chunks) and uses short
timers (``loss_timeout`` 96, ``resync_period`` 64, ``guard_time`` 32,
``drain_time`` 4 cycles).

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
     - 280
     - 113
     - PASS
   * - 3
     - 284
     - 106
     - PASS
