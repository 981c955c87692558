Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each row below is a fault they showed with a
concrete case, and the plan was fixed before any RTL was written. Rows R14
to R18 come from a second review of the fixed plan. Rows R19 to R23 come
from writing the interface specification and the protocol models. Rows R24
to R32 come from the review of the table pipelines described in Unit
interfaces, which moved every per-context table into register files, and of
the link transmit buffers and park gating, before that RTL was changed.
Rows R33 to R35 come from the review of the class 3 transmit path (Unit
interfaces, link transmit), in which class 3 got its own path from icred
and its own queue in each link, before that RTL was written.
Rows R36 to R40 come from the review of the shared ingress buffer
(reserves, dynamic class and VOQ limits) before its RTL was written. The
same review worked through a class-3 burst while classes 0 to 2 hold every
shared slot, one hot destination with the others idle, and the free count
moving in the cycle of a decision, and found no fault beyond these rows.
Rows R41 to R46 come from the review of the class 3 egress queue of rob
(Unit interfaces, egress queues and class 3) before its RTL was written.
That review also worked through a class 3 packet whose cells arrive out of
order while class 0 drains, and the beat order of packets and null beats at
the egress port, and found the text right in both.
Row R47 comes from a top-level test that missed its target, not from a
review. It is kept here because the fault lies in the class 3 credit loop of
the plan. Rows R48 and R49 come from top-level runs that hung or cut
packets. The fix of R48 changes the credit rules of the destination, and
that of R49 the answer to a restart and the credit return of class 3. Row R50
comes from a fault report against the restart protocol after its RTL was
written, and the protocol was changed in the model before the RTL. Row R51
comes from the review of the write streams from lrx into rob (Unit
interfaces, link receive and reorder buffer, write streams) before that RTL
was changed. Rows R52 to R54 come from the review of the plans of R48, R50
and R51. Row R55 comes from a top-level case, a reset of one adapter in the
middle of a cell, and is kept here because the fault lies in the link rules
of the plan. Rows R56 and R57 come from the review of the R55 fix. Row R58
comes from a top-level test of the spare rule for restarts. Row R59 comes
from a fault report against the block disable rule of the plan.

The last column names the test or run that shows each case. Top-level tests
run in ``make test-top`` (``dv/tests.list``) or ``make test-long``
(``dv/tests_long.list``), unit testbenches in ``make test-unit``, where a
phase or case of a testbench is named as it is printed in its log. A case
that no test or run shows is marked "not covered". ``make formal`` runs in
CI, and every one of its tasks passed on the present sources when run on its
own at the depth that the proofs page gives. ``make formal-sim`` runs the
same properties in simulation.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - row
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Three sources send 64 KB class 0 packets to one destination. Source
       A owns egress class 0, but round-robin grants give B and C two thirds
       of the chunks, and their cells cannot drain until A's packet ends.
       Egress runs at a third of line rate, and after about 60 chunks A gets
       none, so the buffer deadlocks until a false loss timeout cuts A.
     - high
     - Owners of open egress packets are granted first. Non-owners of a
       class hold at most the chunks left after ``OWNER_RESERVE``.
     - ``tb_lfa_egrant`` phase ``owners`` (``make test-unit``)
   * - R2
     - Lower-class packets admitted below their threshold grow past it,
       because admission is per packet. The ingress slots run out and
       ``tready`` falls, so a class 3 command to a healthy destination waits
       behind a destination that grants nothing.
     - high
     - Hard per-class ceilings that add up to no more than the slots. A
       packet that reaches its ceiling is ended with ``aborted`` and the rest
       is dropped and counted. ``tready`` never falls for lower-class space.
     - ``review_r2_ceiling`` (``make test-top``)
   * - R3
     - The host pauses a class 0 packet for 2,048 cycles to send a 64 KB
       class 1 packet. The loss timeout fires and cuts a packet that lost
       nothing. A skip can also move ``E`` past the grant edge and leak a
       chunk.
     - high
     - A context waits only on evidence that the cell was sent. The sweep
       never acts at or beyond the grant edge.
     - ``review_r3_host_pause`` (``make test-top``), ``make model``
       (``rob_pipe``)
   * - R4
     - A late cell passes lookup and needs 8 or more cycles to write its
       beats. The sweep sees its slot empty, skips it and frees the chunk,
       the chunk is granted to another context, and the write then lands in
       the new owner's slot.
     - high
     - Slot state filling from header acceptance to the last beat. A filling
       slot is never marked lost, and its chunk is not freed.
     - ``make formal`` (``p_rob_lost_not_filling`` proved by induction,
       ``p_rob_free_not_filling`` bounded to depth 10, which reaches no chunk
       free), ``make formal-sim``, ``make model`` (``rob_pipe``)
   * - R5
     - A class 0 VOQ empties in mid-packet because the host interleaved
       another class. Its credit return marks slots skipped, the destination
       treats that as loss and cuts a good packet.
     - high
     - Returned sequence numbers have their own slot state and are stepped
       over silently inside or between packets.
     - ``review_r5_credit_return`` (``make test-top``), ``tb_lfa_icred``
       idle gap for credit returns (``make test-unit``), ``make model``
       (``return_faults``, a return inside the second packet), ``make
       model-findings`` (``no_return_move``, ``no_return_held``)
   * - R6
     - One per-class ``restart_ack`` is lost. The repeated restart makes the
       destination flush a flow that is already running, and sequence
       numbers and grant edges diverge in a fault-free run. A repeat still in
       flight when the ack arrives does the same without any loss.
     - high
     - One ack per flow pair, a 2-bit epoch chosen by the destination in
       data and end-to-end control cells, a guard time in which a repeat is
       answered again without a flush, and a source that ignores an ack with
       its current epoch.
     - ``make model`` (``restart_faults``, with lost, duplicated and
       reordered messages), ``tb_lfa_icred`` mixed traffic with lost grants
       and stray restart answers (``make test-unit``)
   * - R7
     - VOQ_STATE is sent only at occupancy levels that grow by four. A
       steady 95% class 0 flow reports once, runs out of credit and does not
       cross a level again for about 1,500 cycles, so egress idles. A late
       VOQ_STATE can also lower the demand edge.
     - high
     - Report when demand moves a chunk past the last report and when the
       sent edge enters the last granted chunk with cells queued. The
       destination keeps the larger of the stored and received edges.
     - ``tb_lfa_icred`` grants only in answer to VOQ_STATE (``make
       test-unit``), ``review_r7_steady_flow`` (``make test-top``)
   * - R8
     - Class 3 shares one round robin and the pacer with class 0. At 50%
       load against two saturating class 0 sources it gets a third of the
       grants, and a sparse renewal waits about 350 cycles.
     - high
     - Class 3 is served first at the destination, with first claim on
       pacer tokens and a bounded debt, inside the per-source cap.
     - ``review_r8_class3_vs_class0`` (``make test-top``), ``tb_lfa_egrant``
       phase ``order`` (``make test-unit``)
   * - R9
     - Class 3 renewal "as chunks drain" re-grants every chunk that a
       command burst received beyond the standing credit, so class 3 chunks
       stay locked in the egress buffer.
     - medium
     - Renew only while the class 3 grant edge is less than ``STANDING``
       chunks ahead of ``E``.
     - ``tb_lfa_egrant`` grant checks (every grant against demand or
       standing credit, in every phase, ``make test-unit``), ``make formal``
       (``p_eg_grant_reason``, bounded to depth 19), ``make formal-sim``
   * - R10
     - The host ports interleave classes with the same ``tid`` and ``tdest``,
       which AXI4-Stream forbids, so a standard FIFO or router on the host
       path would merge packets.
     - medium
     - Ingress ``tid`` carries the class and must match ``tuser``. Egress
       ``tid`` is ``{class, source}``.
     - ``review_r10_tid`` (``make test-top``)
   * - R11
     - With a store-and-forward switch model a 200-byte class 3 cell is
       serialised twice, and the zero-load path comes to about 93 cycles
       plus latency, over the 90-cycle target.
     - medium
     - The switch model cuts through, and its fixed latency runs from first
       word in to first word out.
     - ``latency`` (``make test-top``)
   * - R12
     - At 10% load traffic comes in bursts of about 1,000 cycles every
       10,000. A short load window parks links in the gaps and unparks them
       per packet, and parking six links one at a time does not fit in
       20 us.
     - medium
     - Target link count from a long average, all surplus links parked
       together with parallel drains, unpark on a backlog score of cells
       waiting in credit.
     - park controller decisions against a model of the average and the
       backlog score, and all surplus links requested in one cycle
       (``tb_lfa_regs``, ``make test-unit``), ``park_backlog_unpark``
       (``make test-top``), ``park_low_load`` and ``park_after_full_load``
       (``make test-long``, listed as known issues for the class-3 p99
       latency)
   * - R13
     - After a header check failure the hunt locks onto payload. The false
       cell fails CRC, its credit goes back to a garbage class, the
       ``LINK_SYNC`` shortfall returns it again, and link credit inflates
       until a receive buffer overruns.
     - medium
     - Credit is returned only for cells that pass CRC. Everything else is
       settled by the ``LINK_SYNC`` shortfall.
     - ``review_r13_bit_errors`` (``make test-top``)
   * - R14
     - An adapter resets alone while the switch element keeps running. The
       switch's link counts still hold the old totals, so the two ends of
       each link disagree on credit from the first cell.
     - high
     - Link initialisation with ``LINK_INIT`` and ``LINK_INIT_ACK``, which
       clear both ends of the link.
     - ``case_link_reset_alone`` and ``link_init_echo`` (``make test-top``)
   * - R15
     - A source resets twice within the guard time. Its second restart is
       taken for a repeat of the first, the destination answers without a
       flush, and the new incarnation's cells continue the old packet.
     - high
     - A source holds off its first restart for twice the guard time after
       its own reset, and ignores acks until then. A peer stays
       disabled for a guard time before it is enabled again.
     - ``case_double_reset_guard`` (``make test-top``), ``tb_lfa_icred``
       hold-off, ``make model`` (``lfa_restart``)
   * - R16
     - Non-owner contexts of two classes take every free chunk. Neither
       owner gets a chunk, so both classes deadlock.
     - high
     - Per-class pools, with the non-owners of a class held to the pool
       less the owner reserve.
     - ``tb_lfa_egrant`` phase ``owners``, classes 0 to 2 (``make test-unit``)
   * - R17
     - A source dies in mid-packet. Its context owns the egress class and
       no later cell ever arrives, so the class is blocked for good.
     - high
     - Owner idle timeout ends the packet cut short, frees the class and
       drops the context's cells up to the next first cell.
     - ``tb_lfa_rob`` ``flush and idle``, which fails unless the owner idle
       timeout fires once (``make test-unit``)
   * - R18
     - Class 3 from one source is limited by the standing-credit loop to
       about ``STANDING`` chunks per round trip, under 30% of line rate.
     - medium
     - Beyond the standing credit, class 3 is granted on demand from its
       pool, ahead of the other classes.
     - ``case_class3_rate`` (``make test-top``)

   * - R19
     - An adapter's ``LINK_INIT`` repeat crosses the answer to the previous
       one. The adapter goes up on the first answer, the switch element
       sends cells against its credit, and then the repeat clears the
       switch's transmit counts again, so the link counts stay out of step.
     - medium
     - ``LINK_INIT`` carries an initialisation number that
       ``LINK_INIT_ACK`` echoes, and only the answer to the latest one is
       taken.
     - ``link_init_echo`` (``make test-top``)
   * - R20
     - A destination resets while a source's restart repeat is in flight.
       The repeat restarts the flow with the epoch the source already runs
       in, the source ignores the answer, and it keeps a grant edge the
       destination never gave.
     - high
     - Hold-off of twice the guard time after a destination reset too.
     - ``make model`` and ``make model-findings`` (``no_dst_hold_off``),
       ``tb_lfa_egrant`` phase ``mixed``, which fails unless reports were
       ignored in the hold-off
   * - R21
     - After a destination reset the first restart picks epoch 1 again,
       the epoch the source used before, and an old cell overtaken by the
       restart request is taken into the new flow.
     - high
     - The new epoch skips the epoch reported in VOQ_STATE ``restart``.
     - ``make model`` and ``make model-findings`` (``no_epoch_skip``),
       ``tb_lfa_egrant`` phase ``mixed``, which fails unless an epoch was
       skipped
   * - R22
     - The first restart answer is lost and the guard, timed from it, runs
       out while a repeat is in flight. A second restart follows, an old
       answer moves the running source back to the first epoch, and a
       packet is spliced.
     - high
     - Every answer restarts the guard, and a synchronised source ignores
       every ``restart_ack``.
     - ``make model`` (built into ``lfa_restart``), ``tb_lfa_egrant`` phase
       ``mixed``, which fails unless a repeat renewed the guard
   * - R23
     - The sweep marks a slot lost in the cycle in which the header looked
       up the cycle before marks it filling, so the cell is written into a
       slot that ``E`` steps over and whose chunk can be granted again.
     - high
     - The accept stage sees the sweep's mark of the same cycle and drops
       the cell as late.
     - ``make model`` and ``make model-findings`` (``no_lost_bypass``),
       ``tb_lfa_rob`` ``race`` at arrival offsets -4 to 4
   * - R24
     - One egress class carrying 1-beat or 2-beat cells gets a decision only
       every third cycle, because the release reads the context's record from
       a register file before each decision. Egress runs at a third or two
       thirds of line rate, and class 0 can overtake a ready class 3 cell.
     - high
     - The release finds the head chunk of the picked context in the chunk
       table and takes ``E`` from it, so no table read stands before a
       decision and no cycle is added.
     - ``tb_lfa_rob`` ``stream``, ``priority`` and ``streams skew 0..7``
       (``make test-unit``), ``latency`` (``make test-top``)
   * - R25
     - After a restart flush the head-missing flag of the four contexts stays
       clear, so the standing grant of the new epoch sets no expected bit and
       the context never releases another cell.
     - high
     - The flush reset step sets the head-missing flag, clears ``ready`` and
       marks ``E`` and the sent edges as cleared. Assertion
       ``a_alloc_head_missing``.
     - ``tb_lfa_rob`` ``flush and idle`` and ``flush skew -4..4`` (``make test-unit``)
   * - R26
     - The loss sweep's stamped flag is cleared only by a grant, so a second
       wait in the same chunk after an earlier one ended is marked lost a few
       cycles after its evidence appears.
     - medium
     - Every sweep visit that finds no wait clears the flag, and the stamp
       records the slot it timed. Assertion ``a_loss_not_early``.
     - ``tb_lfa_rob`` ``race`` at offsets -4 to 4 and ``random`` (``make test-unit``), ``a_loss_not_early`` in every run
   * - R27
     - An enqueue in the cycle in which the walker decides a credit return
       lets the scheduler pick that VOQ with its credit bit from before the
       return. The cell is numbered past ``G`` and sent without credit.
     - high
     - A VOQ whose credit return or flush is in the two stages after the
       decision is masked from the scheduler. Assertion ``a_pick_in_credit``.
     - ``tb_lfa_icred`` credit returns meeting an enqueue of their VOQ
       (``make test-unit``)
   * - R28
     - A restart or disable leaves the credit bits of classes 0 to 2 set, so
       after the new epoch is adopted up to three cells per VOQ leave against
       a grant edge of 0 and are dropped at the destination.
     - high
     - The apply step clears the credit bits of the destination's four VOQs in
       the same cycle. Assertion ``a_cred_zero_edge``.
     - ``tb_lfa_icred`` GRANT then restart in consecutive cycles, and mixed
       traffic with destination restarts (``make test-unit``)
   * - R29
     - After reset the enqueue and dequeue totals of ``lfa_icred`` hold
       whatever the register file contains, and a restart could zero the
       dequeue total with the sequence number. The cell count is wrong and a
       dequeue is issued for an empty VOQ.
     - high
     - Per-VOQ known flags, set by reset, make an unwritten total read as
       zero. A restart zeroes the sequence number only. Assertions
       ``a_avail_exact`` and ``a_pick_has_cell``.
     - ``tb_lfa_icred`` from random RAM and flop contents, both builds (``make test-unit``)
   * - R30
     - A source restart clears the grant tables of its contexts but leaves
       their hungry bits set, so a context is granted a chunk with no demand,
       and repeated restarts use up the non-owner part of a class pool.
     - medium
     - The clear drops the four hungry bits in the same cycle as the known
       bits.
     - ``tb_lfa_egrant`` case ``clear_race`` (``make test-unit``)
   * - R31
     - The planned reset sweep of the ibuf VOQ tables keeps ``free_valid`` low
       for 256 cycles, so a packet sent right after the block is enabled in
       the first cycle out of reset has to stall ``tready`` or be lost.
     - medium
     - No sweep. Known bitmaps mark the VOQ entries written since reset, and
       an unwritten entry reads as an empty VOQ.
     - ``tb_lfa_ibuf`` slot offer within two cycles of reset (``make test-unit``), ``case_reset_first_cycle`` (``make test-top``)
   * - R32
     - The clock gates of a parked link close on the present park state, so a
       ``LINK_INIT`` arriving on a parked link pulses ``link_clear`` while the
       counts are not clocked, and the far end restarts against a stale credit
       limit. An ``UNPARK`` asked for in that cycle can be lost until the
       retry.
     - medium
     - The gate enables also look at the next park state, and the receive gate
       opens on ``link_clear`` and on every received word. Assertions
       ``a_gate_open_when_busy`` and ``a_gate_open_on_word``.
     - ``tb_lfa_link`` ``far-end LINK_INIT while parked`` and ``unpark on
       demand`` (``make test-unit``)
   * - R33
     - Two usable links, a class 3 stream of 64 KB packets offered at host
       rate, and a class 0 cell X1 committed to the lower queue of link 1
       just before the stream starts. Each time a link nears a cell boundary
       a class 3 cell is ready and starts ahead of X1, so X1 waits for the
       whole stream (about 16,000 cycles). The sent edge of the class 0 VOQ
       already counts X1, so the destination marks it lost after
       ``LOSS_TIMEOUT`` and cuts a packet on a lossless fabric.
     - high
     - A lower head is overtaken by one class 3 data cell at most. Once
       overtaken it starts before the class 3 queue, and the link reports its
       total backlog as its class 3 backlog until then. Assertion
       ``a_overtake_once`` in ``lfa_ltx_link``.
     - ``c3_stream_lower``, ``c3_park_queued``, ``c3_down_queued`` and
       ``c3_voq_order`` (``make test-top``). The assertion runs in every
       top-level test.
   * - R34
     - The same class 3 stream keeps a class 0 cell in the ``cell`` register
       of icred, because class 3 is taken first whenever a link has room.
       The emptying VOQ_STATE counts the presented cell as sent, and the
       destination marks it lost as in R33.
     - high
     - The dispatcher marks a presented lower cell passed when a link could
       have taken it and class 3 data went instead, and a passed cell goes
       ahead of class 3 at the next chance. The proposed search of the
       output registers for the sent edge was not taken, because it changes
       what a report counts as sent. Assertion ``a_passed_first`` in
       ``lfa_ltx_dispatch``.
     - ``c3_overtake_presented`` and ``c3_stream_lower`` (``make
       test-top``). The assertion runs in every top-level test.
   * - R35
     - GRANT G, VOQ_STATE V and class 3 data D1 and D2 wait on four idle
       links with the data turn first and the control turn at VOQ_STATE.
       Pairwise alternation takes D1, V, D2, G, so G waits for two data
       cells, against the stated bound of one.
     - low
     - One round robin over GRANT, VOQ_STATE and class 3 data. Each waits
       for at most one cell of each other kind.
     - ``c3_control_mix`` (``make test-top``)
   * - R36
     - A flush takes a class below its reserve. With ``F`` at 0 and the free
       list holding only class 3's 64 reserve slots, a flush of 100 class-0
       cells moved them out of the class count at once while the walker
       returned them one a cycle. Class 0 then took its reserve from the free
       list with one-beat packets, and a class-3 burst found no slot with
       ``occ[3]`` below its reserve, so ``tready`` fell.
     - medium
     - A flushed cell stays in its class until the walker puts its slot on
       the free list, and the walker carries the chain's class. A flush no
       longer changes the reserve sum. Assertions ``a_reserves_kept`` and
       ``a_shared_room_safe``.
     - ``tb_lfa_ibuf`` case ``admission flush below reserve`` and the
       assertions in every random phase with flushes (``make test-unit``)
   * - R37
     - Software raises ``RESERVE[0]`` from 32 to 100 while ``F`` is 0.
       Class 0 takes 60 more slots as reserve takes, which are not counted
       as shared, from the free slots that back class 3's reserve, and a
       class-3 burst then finds the buffer empty.
     - low
     - The reserve in force climbs to a raised value one slot per cycle,
       only in cycles with a free shared slot and no shared take, and each
       step counts as a shared take. A lowered value is in force at once.
     - ``tb_lfa_ibuf`` case ``admission reserve raised`` (``make test-unit``)
   * - R38
     - Class 3 at its reserve with the buffer full sends a cell and offers a
       command the next cycle. The given-back slot needs up to four cycles
       through the free-list staging, ring and prefetch, so ``tready`` stays
       low though class 3 is below its reserve, against the text "never held
       back".
     - low
     - Text: ``tready`` is low at most until four cycles after the last of
       class 3's own slots was given back.
     - ``tb_lfa_ibuf`` case ``admission class-3 reserve`` (a slot offered
       within four cycles of a return to a full buffer, ``make test-unit``)
   * - R39
     - One-beat packets to one VOQ, one a cycle. A cell is queued three or
       more cycles after its last beat and the bit is seen a cycle after
       that, so at least three packets beyond an exact VOQ limit are
       admitted, not "one or two".
     - low
     - Text: the VOQ limit also lets in the packets whose cells are not yet
       queued. The testbench window was already wide enough.
     - ``tb_lfa_ibuf`` case ``admission hot VOQ`` (``make test-unit``)
   * - R40
     - Later cells were checked only against the reserve and the free shared
       slots. A 64 KB class-0 packet admitted just below the class limit
       (``use`` 575, ``F`` 288) took class 0 to 863 of 1,024 slots, and a
       class-1 packet of more than 65 cells was then ended by
       ``CEILING_ABORT``.
     - medium
     - A later cell outside the reserve also needs ``use`` below the class
       limit plus a headroom ``H`` of ``IBUF_SLOTS / 16`` slots, as the gap
       between threshold and ceiling gave before.
     - ``tb_lfa_ibuf`` case ``admission dynamic limit`` (``class_full``
       against the testbench's own ``F``, ``make test-unit``)
   * - R41
     - Eight links fill the egress of a node with a 64 KB class 0 packet,
       and a class 3 command cell C is committed while beat 4 of lower cell
       L0 is at the port and L1 beat 0 enters the output FIFO. L0 beats 5 to
       7 and all of L1 leave before C, two lower cells, against the text
       that C waits for at most the one lower cell that had started.
     - medium
     - The interface gives the wait as at most ``BEATS_PER_CELL + 3`` lower
       beats (the rest of the started cell and the four FIFO beats), after
       which C goes ahead of every other lower cell.
     - ``tb_lfa_rob`` ``class 3 wait`` (40 commands into a class 0 stream
       of full cells, at most ``BEATS_PER_CELL + 3`` lower beats after each
       is due) and ``priority`` (class 3 ahead of three queued lower cells),
       ``make test-unit``
   * - R42
     - One-beat class 0 packets at line rate fill the output FIFO with four
       whole lower cells while the reader starts a fifth, and a class 3
       cell then waits for five lower cells.
     - low
     - Text: the wait is bounded in beats, and with short lower cells the
       beats may belong to up to five cells.
     - not covered
   * - R43
     - The rule was given from the release of a cell, which the ports do
       not show and which the counter table already uses for delivery, so
       a test could not check it.
     - low
     - The wait is counted from the cycle in which the cell would leave an
       idle egress port, given the arrival of it and every cell before it
       in its flow at the link receive ports.
     - not covered
   * - R44
     - ``tready`` low while L0 is the one-beat last cell of a 4,114-byte
       packet. The reader finishes L0 and puts L1 beats 0 to 2 into the
       FIFO, so a class 3 cell committed then leaves after L0 and all of L1.
     - low
     - Inside the beat bound of R41. The units text says that the FIFO
       beats can belong to two full lower cells or five one-beat cells.
     - ``tb_lfa_rob`` ``priority`` for full cells (``make test-unit``), the
       short last cell not covered
   * - R45
     - The text said a full queue holds the decision "in the same way as a
       busy class", which reads as if the other classes could still
       commit.
     - low
     - Text: when the chosen class is busy or its queue is full, nothing is
       committed in that cycle.
     - ``tb_lfa_rob`` ``priority`` and ``stream`` (``make test-unit``)
   * - R46
     - A restart flush waits for both egress queues to empty. If the
       arbiter kept committing, class 3 from other sources at the egress
       rate would keep the class 3 queue busy and delay the restart answer
       past ``DRAIN_TIME``.
     - medium
     - The flush holds the arbiter from the cycle after its request, so
       the queues only drain while it waits. Text added.
     - ``tb_lfa_rob`` ``flush and idle`` and ``hazards`` (flushes against
       traffic, ``make test-unit``). A class 3 stream at the egress rate
       during a restart is not covered.
   * - R47
     - Links 2 and up parked, class 3 commands of 200 bytes every 52 cycles
       (24% of the two links) and class 0 packets of 4,114 bytes that fill
       both links in both directions. Class 3 holds ``STANDING`` (1) chunk
       of standing credit, and the destination renews it only when the last
       cell of the chunk arrives, so the first cell of every chunk waits for
       the GRANT. That GRANT shares the destination's link and the switch
       with class 0 cells, and the data cell then shares the source's link.
       The class 3 p99 latency rises by 82 cycles against the target of 80.
     - medium
     - None yet. The transmit path is not the cause (three overtakes of a
       lower head instead of one gave the same latency). With ``STANDING``
       written to 2 the same run meets the target (rise 44). At reset values
       the large build spends all 128 reorder chunks on the pools and one
       standing chunk per peer, so a second standing chunk, or a renewal
       before the chunk has drained, has to be paid for in pool chunks.
     - ``review_r8_two_links`` (``make test-top``), a known issue
   * - R48
     - The owner of an open egress packet is left without a chunk. With
       ``OWNER_RESERVE`` 0 and ``CLASS_POOL[0]`` 2, a paused class 0 owner
       holds no chunk and another source takes both chunks of the pool, so
       the owner is answered with its old edge for ever. With ``STANDING`` 0
       other sources fill ``CLASS_POOL[3]`` behind the open class 3 packet in
       the same way. With ``STANDING`` 1, the host holds ``tready`` low in
       the last cell of the owner's standing chunk. The chunk stayed held
       until its cells were read out, so the renewal waited for the host,
       and the owner idle timeout cut the packet.
     - high
     - A chunk stops being held when ``E`` passes it (rob reports the pass
       apart from the free), so the standing renewal follows ``G - (E >>
       2)``. Other contexts leave the owner the last chunk of its pool
       (class 3 only with ``STANDING`` 0). When the pools and standing
       credit come within 8 chunks of the buffer, grants other than a
       standing renewal and an owner's next chunk leave ``SPARE_CHUNKS`` (12)
       chunks free for the space of passed chunks still in the egress queues. The
       software rules are unchanged.
     - ``tb_lfa_egrant`` cases ``owner_reserve_zero``, ``standing_zero``,
       ``renew_stalled`` and ``spare_owner`` (``make test-unit``), ``make
       formal`` (``p_eg_owner_reserve``, ``p_eg_top_owner_reserve``,
       ``p_eg_spare``)
   * - R49
     - ``STANDING`` 0 and ``CLASS_POOL[3]`` 2. Two sources end their last
       class 3 packets inside a chunk and go idle. Class 3 has no credit
       return, so each keeps its partly used chunk, and together they hold
       the whole pool. A third source's next packet is never granted a
       chunk, and as it has not started at egress, it is no owner.
     - high
     - The answer to a restart (GRANT ``restart_ack``) carries the
       destination's ``STANDING`` in ``sent_edge``, and the source keeps one
       bit per destination from the answer it adopted. The idle class 3 VOQs
       of a destination with ``STANDING`` 0 return the rest of a partly used
       chunk as classes 0 to 2 do. egrant and rob take the returned range of
       class 3 exactly as that of the other classes. With ``STANDING`` above
       0 class 3 returns nothing, because the partly used chunk is standing
       credit.
     - ``tb_lfa_icred`` phase ``STANDING 0`` and ``tb_lfa_egrant`` case
       ``class3_return`` (``make test-unit``), ``class3_standing_zero``,
       ``c3_return_standing_zero`` and ``c3_return_lost`` on large4 and
       small4, ``restart_ack_standing`` and ``c3_no_return_standing`` on
       large and small (``make test-top``), ``make model`` (``return_``
       runs)
   * - R50
     - Two adapters hold different ``GUARD_TIME`` values that both keep the
       software rule, 6,000 and 900. The adapter with 900 clears the other
       in ``PEER_MASK`` for 900 cycles, or resets. Its restart reaches the
       other inside the 6,000-cycle guard and is taken for a repeat. After
       the clear the answer carries the epoch the source already holds, so
       the pair never synchronises. After the reset the answer carries the
       old epoch and grant edge, and the new cells are spliced onto the old
       context.
     - high
     - Restart messages carry the sender's ``GUARD_TIME``, and each end uses
       the smaller of its own and the peer's value as its window. A
       VOQ_STATE ``restart`` with the destination's current epoch is always
       new, which also covers a clear while a repeat is still in flight.
     - ``make model`` (``restart_peer_mask``, ``restart_mask_window``,
       ``restart_reset_window``), ``make model-findings`` (``no_min_guard``,
       ``old_guard_peer_mask``, ``no_epoch_new``), ``tb_lfa_egrant`` case
       ``peer_guard`` and ``tb_lfa_icred`` destination with a shorter guard
       time (``make test-unit``), ``guard_mask_toggle`` and
       ``guard_peer_reset`` (``make test-top``)
   * - R51
     - One peer sends 64-byte packets of one class. rob took every cell of
       a write stream through an idle, a header and a write state, so a
       two-beat cell held its stream for four cycles, and lrx bound each
       group of links to one stream, so with the far end using mostly the
       low links one stream carried nearly every cell. The egress carried a
       beat in 0.56 of its cycles. With two peers of 64 KB packets, a class
       3 cell also waited behind the lower cells of the other links of its
       group, and up to 20 lower beats (28 in the small build) left after
       it was due, against 11 and 19.
     - high
     - rob queues three beats per stream and checks the next header while
       the cell before is written, so cells follow each other without a
       gap. lrx picks one cell a cycle from any link for either stream,
       class 3 first, and holds a long lower cell back while the other
       stream is far from its end. The header pick and the cell memory
       favour class 3. Text added.
     - ``tb_lfa_rob`` ``stream 64``, ``stream 64 one``, ``stream 65 one``
       and ``class 3 wait`` (``make test-unit``), ``c3_egress_overtake``
       (``make test-top``)
   * - R52
     - Review of R51. Peers stream 64 KB class 0 packets to one adapter,
       and a full class 0 cell and then a one-cell class 3 command arrive
       on the same link. The link buffer has one read port, so the command
       waits while the class 0 cell is read onto a stream, which starts
       only once the other stream is near its end. Meanwhile the egress
       reader starts further lower cells, and up to 20 lower beats (36 in
       the small build) leave after the command was due, against 11 and 19.
     - high
     - Each link buffer keeps its class 3 data cells in a descriptor queue
       of their own, and a class 3 cell takes the read port of its link from
       a lower cell on the other stream, which pauses. Rows are freed in
       ring order from the older of the two queues' first unfinished cells.
       Text added.
     - ``egress_c3_wait`` large4 and small4 and ``c3_egress_overtake``
       (``make test-top``), ``tb_lfa_link`` phase ``class 3 behind class
       0`` (``make test-unit``)
   * - R53
     - Review of R48. The pools and standing credit come within 8 chunks of
       the buffer, the owner of class 0 holds its last chunk and other
       sources fill the pool. Further peers are enabled, and their restart
       standing chunks, which never wait for the spare chunks, take the
       last free chunks. The host then holds ``tready`` low in the owner's
       last released cell. The owner's next chunk finds no free chunk until
       the port moves, and ``OWNER_IDLE`` can cut the packet.
     - medium
     - The standing chunks of a restart leave ``SPARE_CHUNKS`` chunks free
       like a pool grant. The restart places only those the spare allows and
       answers with the lower edge, and the standing rule grants the rest in
       later GRANTs once the spare is free. Only a standing grant after
       ``G`` has reached ``STANDING`` since the restart counts as a renewal.
     - ``tb_lfa_egrant`` case ``spare_restart`` (``make test-unit``),
       ``spare_restart_standing`` large4 and small4 (``make test-top``),
       ``make formal`` (``p_eg_spare``)
   * - R54
     - Review of R50. Both adapters hold ``GUARD_TIME`` near its largest
       value. The source restarts, stays synchronised for about 2^20 cycles
       and then resets. The destination's 20-bit answer stamp has wrapped,
       so the age it reads is short, the restart is taken for a repeat, and
       the new cells are spliced onto the old context.
     - medium
     - The answer stamp has one bit more than the guard timer, the sweep
       clears the window bit of every node whose age has reached its
       window, and an assertion bounds the age of a set bit. The source's
       adopt stamp already had the extra bit and gets the same assertion.
     - ``tb_lfa_egrant`` case ``guard_wrap`` (``make test-unit``)
   * - R55
     - Two adapters joined link by link with ``link_up_i`` high throughout.
       One adapter is reset while it sends full data cells, a few words into
       each. The far end ends a cell only at the length its header gave, so
       it takes the next words, the reset adapter's ``LINK_INIT`` cells, as
       the rest of the cut cell. Up to 16 of them are swallowed, and the link
       stays dead for about 16 ``LINK_INIT_TIMEOUT``. The far end keeps the
       link ``UP`` and sends cells that the reset end discards, and packets
       sent after both sides have synchronised again are lost. A switch
       element at the far end is caught the same way.
     - high
     - After reset and whenever ``link_up_i`` rises, an end sends 34 fill
       words of all ones before its first ``LINK_INIT`` (Interface
       specification, Link initialisation). The fill ends any cut cell,
       which fails its CRC, and fails every header check, so the far end
       hunts and frames the ``LINK_INIT``. A receive rule that abandons a
       cell on a ``LINK_INIT`` inside its body was not taken, because
       payload can carry such a word pair.
     - ``link_reset_cell`` (``make test-top``), ``tb_lfa_link`` ``adapter
       reset in a cell`` (``make test-unit``)
   * - R56
     - Two adapters leave reset together with ``INT_ENABLE.DROP`` set. Each
       far end hunts through the 34 fill words of every link and counts
       ``HDR_FAIL`` 1 and ``HUNT_WORD`` 34 per link, so ``INT_STATUS.DROP``
       is set and ``irq_o`` rises with no fault present. Every peer or
       switch reset does the same.
     - medium
     - A receiver drops a header candidate whose first word is a fill word
       without a count, at a cell boundary and in the hunt (Interface
       specification, Receiving cells). Such a candidate fails anyway on
       ``ctype`` 15, so framing is unchanged and a false lock on payload is
       no more likely. Only a cell cut by the fill counts, once, in
       ``CRC_FAIL`` (or ``HDR_FAIL`` when the cut fell inside its header).
     - ``link_reset_cell`` (``make test-top``), ``tb_lfa_link`` ``far-end
       fill`` and ``adapter reset in a cell`` (``make test-unit``)
   * - R57
     - ``LINK_INIT_TIMEOUT`` below the link round trip. With 16 cycles on
       the wire each way and a timeout of 1 or 32, the answer to
       ``LINK_INIT`` n arrives about 41 cycles after it left, later numbers
       have gone out by then, and the echo rule takes only the answer to
       the last one, so the link never comes ``UP``. No rule forbade the
       value.
     - medium
     - A software rule: ``LINK_INIT_TIMEOUT`` is longer than the link round
       trip plus 36 cycles, for the far end's fill or cell in transmission
       and its own ``LINK_INIT`` (Interface specification, Software rules).
       A minimum in the design was not taken, because the block cannot see
       the round trip of the gaskets, SerDes and far end. Shorter values,
       0 and 1 included, still repeat ``LINK_INIT`` as written.
     - ``link_timer_zero`` (``make test-top``) for the repeats. The stuck
       link is not covered.
   * - R58
     - Small build, three peers, ``STANDING`` 7 and pools of 5, 2, 2 and 2,
       which keep the rule on the sum of pools and standing credit. Once
       every peer holds its standing credit, 21 of the 32 chunks are held
       and 11 are free, so the spare rule (more than ``SPARE_CHUNKS`` free)
       stops the last standing chunk of a restart and every pool grant,
       and classes 0 to 2 wait for ever.
     - high
     - A software rule: ``STANDING x (enabled peers)`` is at most
       ``ROB_CHUNKS - SPARE_CHUNKS - 1`` (19 in the small build, 115 in
       the large one), so the spare rule always finds room once the pools
       are empty. A spare that shrinks with the standing credit already
       held was not taken, because an owner's next chunks still need the
       full spare while other pools are full.
     - ``spare_restart_standing`` small4 (``make test-top``) runs at the
       largest ``STANDING`` the rule allows and checks that the third
       peer's class 3 edge reaches it
   * - R59
     - The PCS holds ``link_tx_ready_i`` low on every link while the block
       is disabled. The plan let a cell already committed to a link leave
       early in the disable, because it held link credit, and withdrew only
       icred's offers. With ready low nothing leaves, so data cells,
       VOQ_STATEs and GRANTs of the old epoch wait in the link queues and
       in egrant's output and go after the enable, ahead of the restart.
       A peer cleared in ``PEER_MASK`` had the same fault.
     - high
     - Every data cell, VOQ_STATE and GRANT that has not started on a link
       is discarded at the disable of the block or of its peer, and its
       link credit is given back. ltx takes nothing for a disabled peer,
       icred and egrant withdraw their offers, and a cell whose first word
       is on offer is finished, because an offered word stays until it
       moves.
     - ``disable_ready_low`` and ``peer_disable_ready_low`` on both builds
       (``make test-top``), and the phases with ready low of the link unit
       testbench

Design decision
---------------

Sequence numbers are assigned at dequeue in ``lfa_icred``, not at
segmentation in ``lfa_seg`` as the unit list of the requirements has it. A
peer restart or a credit return then renumbers nothing that is already
queued.
