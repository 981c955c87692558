Unit interfaces
===============

The eight units of Lydd-FA meet only through the ports of their modules, and
``lfa_top`` wires them by name. The types used below come from ``lfa_pkg``.
This page gives the meaning and timing of every connection, so that each unit
can be built and tested on its own. What the host, the fabric and software see
is specified in the interface specification (``interface.rst``).

Every valid/ready pair follows the AXI rule: a transfer happens in a cycle
where both are high, valid never waits for ready, and while valid is high and
ready low the payload holds still. Every pulse (``*_valid`` without a ready)
is accepted in the cycle it is high. All units are reset by the synchronised
active-low reset and come out of it with every valid low.

Sequence and chunk numbers are compared in serial arithmetic
(``seq_lt`` and ``chunk_lt`` in the package). Cell ``s`` belongs to chunk
``s >> 2`` and, at the destination, to slot ``s & 3`` of that chunk.

Segmentation and ingress buffer
-------------------------------

``lfa_seg`` to ``lfa_ibuf``

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``free_valid``, ``free_slot``, ``free_take``, ``free_class``
     - ibuf offers the next free slot. seg raises ``free_take`` for one cycle
       to take it for a cell of class ``free_class``; the next slot is offered
       the following cycle, so seg can take one slot every cycle. ibuf counts
       the slot into the class occupancy in the same cycle.
   * - ``reserve_room[c]``
     - class ``c`` holds fewer slots than ``RESERVE[c]``. Compared from the
       occupancy register and the configuration, so a take is seen the cycle
       after it.
   * - ``shared_room``
     - a take outside a reserve is allowed in this cycle.
   * - ``class_over[c]``
     - class ``c`` is at or above its dynamic limit. Registered.
   * - ``class_full[c]``
     - class ``c`` is at or above its dynamic limit plus the headroom ``H``,
       which stops the later cells of its packets. Registered.
   * - ``voq_over[v]``
     - VOQ ``v`` is at or above its dynamic limit, from its last evaluation.
       Registered, one bit per VOQ.
   * - ``wr_valid``, ``wr_slot``, ``wr_beat``, ``wr_data``
     - one host beat written into beat ``wr_beat`` of the slot. Always
       accepted, one per cycle.
   * - ``enq_valid``, ``enq_voq``, ``enq_desc``
     - the cell in ``enq_desc.slot`` joins the tail of VOQ ``enq_voq``. It is
       raised no earlier than the cycle after the cell's last beat was
       written. ``len_m1`` is the payload length minus one, ``first`` and
       ``last`` mark packet boundaries, ``aborted`` marks a packet ended early
       (its ``last`` is also set). icred sees the same pulse.

An ``aborted`` cell always carries at least one byte. seg enqueues a full
cell whose beat had no ``tlast`` only when the packet's next beat arrives, so
that a ceiling or malformed beat at a cell boundary can still end the packet
on the held cell.

Admission
---------

The ingress buffer is shared by the four classes as the interface
specification describes under Admission. lfa_ibuf keeps the accounting and
lfa_seg makes one decision per cycle from registered values only, so the
decision is a few gates deep and a packet is still decided in the cycle its
first beat is accepted.

Accounting
~~~~~~~~~~

lfa_ibuf counts the slots of each class in ``occ_q[c]``: a take adds one in
the cycle of ``free_take``, and each slot given back removes one in its
cycle. Slots come back from the last beat of a read stream, from the release
port, and from the flush walker, which now carries the class of its chain.
The slots of a flushed VOQ therefore stay in their class until they are on
the free list, so a flush never moves a slot out of the sums below, and every
slot is in exactly one of ``occ_q`` and the free list.

The reserve in force is ``res[c] = min(RESERVE[c], climb_q[c])``. A lower
``RESERVE`` is in force at once, and ``climb_q`` follows it down. A higher one
is reached by ``climb_q`` one slot a cycle: in a cycle with ``shared_room``
and no shared take, the lowest class with ``climb_q`` below ``RESERVE`` steps
up by one, and the step goes into ``shared_take_q`` like a take, so ``F``
drops by one for it before the climbed slot can be lent out.

The free shared count is built by a two-stage pipeline in
``lfa_ibuf_admit``, so no adder chain sits between a take and the next
decision:

.. list-table::
   :header-rows: 1

   * - stage
     - registers, written at the end of cycle ``s``
     - seen in
   * - A
     - ``use_q[c] = max(0, occ_q[c] - res[c])``, ``held_q = sum of
       max(occ_q[c], res[c])``, from the values of cycle ``s``
     - ``s + 1``
   * - B
     - ``free_q = max(0, IBUF_SLOTS - held_q)`` (that is ``F``),
       ``class_over_q[c] = use_q[c] >= scale(CLASS[c], F)``,
       ``class_full_q[c] = use_q[c] >= scale(CLASS[c], F) + H``,
       ``voq_limit_q[c] = scale(VOQ[c], F)``
     - ``s + 2``

``scale`` shifts ``F`` left by ``k`` and drops four bits, and saturates at
``2^IBUF_CNT_W - 1``, which is above every count. ``F`` is exact for the
values of cycle ``s``, but the decision in cycle ``s + 2`` must also not lend
out the slots taken in the two cycles between. A shift register
``shared_take_q[1:0]`` keeps one bit per cycle: a take of that cycle was
outside its class reserve (``free_take`` and not ``reserve_room`` of its
class), or a reserve climbed. Then

``shared_room = free_q > shared_take_q[0] + shared_take_q[1]``.

A slot given back in those two cycles is not added, so ``shared_room`` can
only be too cautious, for at most two cycles. Both stages sit behind one clock
gate that opens for two cycles after a take, a return, a climb or a change of
the admission fields, so the pipeline is still at idle. No class ever takes a
slot that another class's reserve needs. ``a_reserves_kept`` checks the exact
sum ``sum of max(occ_q[c], res[c]) <= IBUF_SLOTS`` in every cycle (while the
reserves add up to no more than ``IBUF_SLOTS``), and ``a_shared_room_safe``
checks that ``shared_room`` never passes with that sum at ``IBUF_SLOTS``.

VOQ limit
~~~~~~~~~

A VOQ's count ``et - dt`` lives in the ``ER`` and ``dt`` register files, and
reading it for a first beat would put a RAM read between the beat and its
decision. Instead lfa_ibuf_voq keeps a flop bitmap ``over`` of ``NUM_VOQ``
bits next to ``nonempty`` and ``multi``, and sets each bit where the exact
count is already at hand. With ``L = voq_limit_q[class(v)]``:

* E1 of an enqueue sets ``over[v]`` to ``c + 1 >= L``, where ``c`` is the
  count E1 computes.
* D1 of a dequeue sets it to ``c > 1`` and ``c > L`` (the count after the
  dequeue is ``c - 1``).
* D1 of a flush clears it.
* D1 of a sweep visit sets it to ``c >= 1`` and ``c >= L``.

An empty VOQ never keeps its bit, so a VOQ cannot stay over with nothing
queued. When E1 and D1 meet on one VOQ, E1's value is taken, because E1
already counts the dequeue (see Ordering in one cycle). The sweep is a third
kind of D0 operation. It starts in every cycle in which some ``nonempty`` bit
is set and no dequeue and no flush enters D0, at the VOQ of a ``VOQ_W``-bit
pointer that then steps by one. It reads ``ER`` copy B and ``dt`` copy A like
a dequeue, with the same forwarding, and writes no table, reads no descriptor
or link, leaves the link port to the walker, and does nothing in D2.

Without the sweep, a VOQ whose destination grants nothing would keep the
bit it got when ``F`` was low, however much space came back later. Equally,
a VOQ that got its last cell while ``F`` was high would stay clear while the
other classes fill the buffer. The sweep bounds both to one lap of
``NUM_VOQ`` free D0 cycles, and a dequeue refreshes the bit of a draining VOQ
at once. With nothing queued, the sweep stops and the bitmap is all clear.

Decision in lfa_seg
~~~~~~~~~~~~~~~~~~~

For a well-formed first beat of class ``c`` to VOQ ``v``:

``admit = reserve_room[c] || (!class_over[c] && !voq_over[v] && shared_room)``

and for a beat that needs the slot of a later cell (the held-cell case):

``more = reserve_room[c] || (!class_full[c] && shared_room)``

A refused first beat starts discarding and raises ``admit_drop``. A held
cell that finds ``more`` low is closed with ``last`` and ``aborted`` and
raises ``ceiling_abort``, as the ceiling did before. Every input is a flop or
a compare of flops (``reserve_room``), and ``voq_over[v]`` is a
``NUM_VOQ``-to-1 multiplexer addressed by ``{tdest, tid}`` straight from the
port, so the decision fits the cycle in which the beat is accepted, and
takes, writes and events keep their old timing. A packet admitted through
its reserve is not checked against either dynamic limit, so class 3 is
admitted whenever ``occ[3]`` is below ``res[3]``, which ``a_class3_reserve``
checks.

Because the reserves cover the slots they promise, the free list can be
empty only while every class is at or above its reserve and ``F`` is 0, or
for the cycles in which given-back slots move through the free-list staging,
ring and prefetch (at most four). ``tready`` still follows ``free_valid``.

Configuration
~~~~~~~~~~~~~

``RESERVE`` is read by ``reserve_room`` and the climb in the same cycle and by
stage A, and the factors by stage B, so a lowered reserve reaches the reserve
check in the next cycle and ``F`` in the third, and new factors reach the
dynamic limits in the second. The ``over`` bits follow at their next
evaluation. Stage A recomputes ``held_q`` from ``occ_q`` and ``res`` whenever
either changes, so no stored sum can go stale.

Ingress buffer and credit
-------------------------

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``nonempty[v]``
     - VOQ ``v`` holds at least one cell. Registered: an enqueue or dequeue in
       cycle ``t`` shows in cycle ``t+1``.
   * - ``deq_valid``, ``deq_voq`` (icred to ibuf)
     - remove the head cell of a VOQ. Only issued for a VOQ that holds a cell
       after all earlier dequeues; the same VOQ may be dequeued every cycle.
   * - ``deq_valid``, ``deq_voq``, ``deq_desc`` (ibuf to icred)
     - the removed cell, exactly ``IBUF_DEQ_LAT`` cycles after the request,
       in request order.
   * - ``rel_valid``, ``rel_slot``, ``rel_class``
     - icred drops a dequeued cell (restart, or an offer to ltx withdrawn
       while the block or the cell's peer is disabled) and returns its slot.
   * - ``flush_valid``, ``flush_voq``, ``flush_ready``
     - splice the whole VOQ onto the flush walker in one operation. Its cells
       leave the class occupancy one a cycle as the walker frees their
       slots. icred issues it when a peer is
       disabled, and never dequeues that VOQ in the same cycle. No cell is
       enqueued to a disabled peer.

Ingress buffer and link transmit
--------------------------------

ltx reads cells over ``RD_STREAMS`` (2) streams. Each stream requests one
beat per cycle (``rd_valid``, ``rd_slot``, ``rd_beat``); ibuf grants it with
``rd_ready`` unless the beat's RAM is busy with the seg write or with the
other stream, and returns the data with ``rd_data_valid`` exactly two cycles
after the grant, in order per stream. ``rd_last`` marks the final beat ltx
reads of a cell; when it is granted the slot goes back to the free list and
leaves the occupancy of class ``rd_class``.

Credit and link transmit
------------------------

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``class_ok[c]``
     - some usable link can take a class ``c`` cell now. It is a hint for the
       scheduler; ltx still applies ``cell_ready`` and ``c3_ready``.
   * - ``cell_valid``, ``cell_ready``, ``cell`` (``tx_cell_t``)
     - one data cell of class 0 to 2 to send, with its destination, class,
       epoch and sequence number already assigned. ltx owns the slot from the
       transfer on.
   * - ``c3_valid``, ``c3_ready``, ``c3`` (``tx_cell_t``)
     - the same for one class 3 data cell. ``c3.cls`` is always 3, and
       ``cell.cls`` never is.
   * - ``vs_valid``, ``vs_ready``, ``vs`` (``vs_msg_t``)
     - one VOQ_STATE to send to ``vs.peer``.
   * - ``grant_valid``, ``grant_ready``, ``grant`` (egrant to ltx)
     - one GRANT to send to ``grant.peer``. It stays until ltx takes it,
       unless the peer is disabled (see GRANT queue below).

The two data paths follow the valid/ready rule each on its own, so a class 3
cell never waits for a lower-class cell that ltx has not taken. ltx takes at
most one cell of the four inputs in a cycle. Cells of one path are taken in
the order icred presents them.

A presented cell or VOQ_STATE stays until ltx takes it, with one exception.
ltx takes nothing while ``CTRL.enable`` is clear, nor anything for a peer
whose bit in ``PEER_MASK`` is clear. icred withdraws an offer that is still
up in the second cycle with the enable or its peer's bit clear, so its valid
falls in the third. We wait for the second cycle because icred registers the
enable and the mask and ltx reads them directly, so a valid can only fall
while ltx is sure not to take it. A withdrawn data cell goes back to ibuf on
the release port and counts in ``TX_RESTART_DROP``. The class 3 slot goes
first and the lower slot in the cycle after, and the commit hands over no
cell in either cycle because it shares the port. A class 3 cell whose pull
meets the release of a lower slot waits one more cycle. A withdrawn VOQ_STATE
is not sent.

Credit returns still queued for the VOQ_STATE register are dropped while the
block is disabled, and so is every return to a peer whose bit is clear. Such
a return is marked stale in its queue as soon as the bit is seen clear, so it
is dropped even when the bit is set again before the return reaches the
head. The restart that follows zeroes the edges they carried.

For example, the block is disabled while a class 1 cell and a VOQ_STATE wait
in their registers because every link is busy. Both valids fall two cycles
later, and the cell's slot is released in the cycle after that. The class 0
to 2 cells still in the lower output queue stay there until the enable is
set again, and are then released at commit, because no peer is
synchronised. When one peer is cleared instead, its offers are withdrawn in
the same way while the block runs on, and its cells in the output queues are
released at commit. A cell between pick and commit holds off the peer's next
adopt, so none of them can be sent once the peer is synchronised again.
Nothing of the old epoch leaves icred after the enable, or after the peer's
bit is set again.

The peer that ltx looks up is the destination of a data cell or VOQ_STATE
and the source named in a GRANT. ltx reads the enable and the peer mask directly, so it takes nothing
from the first cycle in which the register holds the write, and icred and
egrant may withdraw such an offer a cycle or two later. A cell that ltx took
earlier and that has not started on its link is discarded there (see
`Parking, link-down, block disable and peer clear`_). The dispatcher forgets
a passed lower cell (see `Dispatcher`_) while the enable or the bit of its
peer is clear, because that cell may be withdrawn.

Link transmit and link receive
------------------------------

Each link has a receive side in lrx and a transmit side in ltx. ltx runs the
link initialisation of the interface specification and owns the link state.

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``link_msg_valid[l]``, ``link_msg[l]``
     - a link-local cell (LINK_CREDIT, LINK_SYNC, LINK_INIT, LINK_INIT_ACK,
       park cells) that passed its CRC on link ``l``, with its four counts.
       lrx has already used a LINK_SYNC for its own settlement.
   * - ``rx_limit[l][c]``
     - lrx's cumulative receive credit limit for class ``c`` on link ``l``,
       in granules modulo 2^16. ltx advertises it in LINK_CREDIT.
   * - ``link_clear[l]``
     - one-cycle pulse: the link is being initialised. lrx discards every
       buffered cell of the link that has not started towards rob, and resets
       its received and returned counts to zero, so ``rx_limit`` equals the
       programmed allocation.
   * - ``link_ready[l]``
     - the link has finished initialisation. While it is low, lrx discards
       every cell of the link except LINK_INIT and LINK_INIT_ACK, which it
       still passes to ltx.

Link receive and reorder buffer
-------------------------------

lrx forwards data cells that passed their CRC over ``WR_STREAMS`` (2)
streams. A cell is a run of beats from ``rxs_sop`` to ``rxs_eop``; the header
``rxs_hdr`` is valid on the first beat. Beat ``b`` carries payload bytes
``b * BEAT_BYTES`` onwards, byte 0 in bits 7:0; bytes past the length are
zero. The number of beats is ``ceil((len_m1 + 1) / BEAT_BYTES)``. rob may hold
``rxs_ready`` low on any beat. The two streams carry unrelated cells, and a
stream may start the next cell in the cycle after the last beat of the one
before.

lrx picks at most one cell a cycle for both streams. Each link buffer keeps
its descriptors in two queues: class 3 data cells go into a class 3 queue,
and every other buffered cell (classes 0 to 2, VOQ_STATE and GRANT) into the
main queue, each in arrival order. The picker looks at the heads of both
queues of every link. It takes a class 3 cell first, otherwise the next main
data cell in round-robin order over the links, and hands it to a stream that
is free or reading the last beat of its cell. Any link may use either stream.
A link reads at most one cell of each queue at a time. A main cell does not
start while its link is reading any cell, and a class 3 cell does not start
while its link is reading another class 3 cell.

The link buffer has one read port. When both streams read from one link, the
class 3 cell takes the port, and the main cell on the other stream reads no
row until the class 3 cell has been read. A class 3 cell therefore never
waits for a lower cell of its own link, queued or started. For example, a
256-byte class 0 cell of link 2 is being read on stream 0 when a 64-byte
class 3 command of link 2 is committed. The command starts on stream 1 in
the next cycle, and stream 0 pauses for the cycles in which the command's
rows are read.

The class 3 queue holds as many cells as the class 3 allocation of a link
can buffer. ``LINK_ALLOC[3]`` is at most 77 granules under the software rules
and a data cell costs at least 2, so 38 entries would do, and the queue has
64 in a register file of its own, with the same two staging entries in flops
as the main queue.

Rows of the ring are freed in ring order, while cells of the two queues
finish in any order. Each queue keeps the number of its cells that have not
finished (being read or waiting) and the start of the oldest of them, or the
end of the cell that finished last in the queue, which lies before it. The
used part of the ring runs from the older of the two starts to the
commit point. A class 3 cell that finishes while an older main cell has not
leaves a hole, whose rows stay in use until the main queue has passed it.
Its credit is held as long, because the far end could otherwise fill more
rows than the allocations cover, and an overrun would drop a cell. Every
other cell returns its credit when its last row is read. The holes of a link
are kept as one sum of granules and the end of the last one, and all of
them are returned together.

Of the short heads (up to ``NEAR_BEATS`` beats) of one context
(source and class) in either queue, only the one with the lowest sequence number takes part,
because the switch often delivers several cells of a flow in one cycle, and
the egress needs the lowest first. For example, with 64-byte cells 273, 274
and 275 of one flow at the heads of links 2, 5 and 0, round robin alone took
274 and 275 first and held 273 back by two cycles. The compare is a plain
one, not serial, so it is a total order and a head always stays eligible.
Only at the wrap of the sequence number does it take the higher cell first.
Long cells keep the plain round robin. With the order applied to them as
well, the class 3 p99 latency rise of ``review_r8_two_links`` (large, seed
150, ``make test-top``) grew from 76 to 122 cycles, which was not traced.

To keep a stream within reach of class 3, a class 0 to 2 cell of more than
``NEAR_BEATS`` (3) beats starts only while the other stream is idle or has at
most ``NEAR_BEATS`` beats left to read. One stream is then always free within
two cycles, so a class 3 cell waits for at most two cycles for a stream, and
otherwise only for class 3 cells. For example, 256-byte class 0 cells
overlap on the two streams by two beats, so classes 0 to 2 still get 8 beats
in 6 cycles in the large build and 16 in 14 in the small one, against one
beat a cycle at the egress port. Cells of up to three beats (up to 96 bytes
in the large build, 48 in the small one) are not held back.

End-to-end control cells leave lrx one at a time: GRANT to icred and
VOQ_STATE to egrant, each on a valid/ready pair with ``peer`` set to the
sending node. lrx drops cells whose destination is not this node's
``node_id``. While the block is disabled it also drops end-to-end control
cells, but it still forwards data cells, and rob drops those because no peer
is synchronised.

Egress grant and reorder buffer
-------------------------------

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``alloc_valid``, ``alloc`` (``chunk_alloc_t``)
     - egrant has granted chunk ``chunk_no`` of context ``ctx`` and placed it
       in physical chunk ``pchunk``. Chunks of one context are allocated in
       increasing chunk number, and rob relies on that order: it enters the
       chunk in its chunk table and finds a context's chunks there by number.
   * - ``pass_valid``, ``pass_ctx``
     - context ``pass_ctx`` no longer holds its oldest chunk: ``E`` has
       passed the end of it, or a flush has discarded it. egrant lowers
       ``H`` of the context. At most one per cycle, always accepted.
   * - ``free_valid``, ``free`` (``chunk_free_t``)
     - rob has released every slot of the physical chunk, and the last of its
       cells has been read out for the egress port. ``used_bytes`` is the
       payload that really arrived in it, for the pacer refund. The pass of
       a chunk reaches egrant no later than its free. At most one per cycle,
       always accepted.
   * - ``edge_valid``, ``edge`` (``rob_edge_t``)
     - from a VOQ_STATE of the current epoch: the source's sent edge, and the
       returned range ``[skip, sent)`` (empty when ``skip`` equals ``sent``).
       rob marks returned slots and keeps the larger sent edge as evidence for
       the loss sweep.
   * - ``flush_valid``, ``flush_src``, ``flush_done``
     - restart of a source: rob ends the open egress packets of its four
       contexts with ``cut_short``, discards their cells, frees their chunks
       through the free port and then pulses ``flush_done``.
   * - ``peer_epoch[n]``, ``peer_sync[n]``
     - the epoch of the flow from source ``n`` and whether it is
       synchronised. rob drops data from an unsynchronised source or another
       epoch.
   * - ``owner_valid[c]``, ``owner_node[c]``
     - the source whose packet holds egress class ``c``. egrant serves the
       owners of classes 0 to 2 ahead of other contexts and keeps pool and
       spare chunks for the owner of every class.

Power control and links
-----------------------

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``park_req[l]`` (pwr_csr to ltx)
     - the park controller wants link ``l`` parked. ltx runs the park
       handshake when it rises and the unpark handshake when it falls, and
       follows a change of mind at the next safe step of the handshake.
   * - ``link_parked[l]`` (ltx to pwr_csr and lrx)
     - link ``l`` is parked: ``PARK_ACK`` has arrived and nothing is sent on
       it in either direction. The link's own logic may stop its clock.
   * - ``link_usable[l]`` (ltx to pwr_csr)
     - link ``l`` is up, initialised, not parked and not draining, so the
       dispatcher may choose it.
   * - ``link_tx_word[l]``, ``link_rx_word[l]``
     - a word crossed the fabric port of link ``l`` this cycle, taken from the
       port handshakes in ``lfa_top``. They feed the load average.
   * - ``host_beat``
     - a beat crossed the host ingress port this cycle, taken from the port
       handshake in ``lfa_top``. It feeds the host load, which sets the links
       a backlog unpark brings back.
   * - ``cell_wait``
     - a data cell in credit waits for link capacity (icred offers a cell on
       either data path and ltx does not take it).
   * - ``cell_offer``
     - icred offers a data cell in credit to ltx on either path, taken or
       not. With ``cell_wait`` it drives the backlog score of the park
       controller.
   * - ``evt`` (``ltx_evt_t``)
     - per-link pulses: park finished, unpark finished, park cell sent again.

Registers and events
--------------------

``lfa_pwr_csr`` drives ``cfg`` (``cfg_t``) from its registers; every field is
static for the units unless the interface specification says a change takes
effect at once. Each unit reports one-cycle event pulses in its ``*_evt_t``
struct; a vector field (one bit per link) may have several bits set in one
cycle. The one event that carries a count is the VOQ flush of lfa_ibuf:
``flush_done`` and ``flush_count`` go straight to lfa_pwr_csr, which adds
the count of flushed cells to ``TX_RESTART_DROP`` in the same cycle as any
cell that lfa_icred discards at dequeue or withdraws from ltx.

Ingress buffer table pipeline
-----------------------------

lfa_ibuf keeps its VOQ lists in ``lfa_ram_1r1w`` register files. Every table
has exactly one writing stage, and where a second stage reads it, it gets a
duplicate copy written by the same stage with the same data. Enqueue and
dequeue never write the same table: the enqueue side owns the tail and the
enqueue total of each VOQ, the dequeue side owns the head and the dequeue
total, and the cell count is the difference of the two totals. Flops hold the
non-empty bitmap, a second bitmap that tells one cell from more, the flushed
chains, and the pipeline registers.

Tables
~~~~~~

Sizes are for the large build (256 VOQs, 1,024 slots). The small build has 64
VOQs and 256 slots and maps the VOQ tables onto one fakeregfile_64x64 each.

.. list-table::
   :header-rows: 1

   * - table
     - entries x bits
     - macros (large)
     - written by
     - read by
   * - enqueue record ``ER`` (tail, enqueue total ``et``, first slot), copy A
     - 256 x 31
     - 2 x fakeregfile_128x64
     - E1
     - E0 (read-modify-write)
   * - enqueue record ``ER`` without the tail, copy B
     - 256 x 21
     - 2 x fakeregfile_128x64
     - E1
     - D0
   * - dequeue total ``dt``, copy A
     - 256 x 11
     - 2 x fakeregfile_128x64
     - D1
     - D0 (read-modify-write)
   * - dequeue total ``dt``, copy B
     - 256 x 11
     - 2 x fakeregfile_128x64
     - D1
     - E0
   * - head record ``HR`` (head slot, ``use_first`` flag)
     - 256 x 11
     - 2 x fakeregfile_128x64
     - D2
     - D0
   * - slot link (successor of each queued slot)
     - 1,024 x 10
     - 8 x fakeregfile_128x64
     - E1
     - D1, flush walker
   * - descriptor (``len_m1``, ``first``, ``last``, ``aborted``)
     - 1,024 x 11
     - 8 x fakeregfile_128x64
     - E0
     - D1
   * - free ring (four returned slots a word)
     - 256 x 40
     - 2 x fakeregfile_128x64
     - free staging
     - free prefetch

The totals are ``IBUF_CNT_W`` bits wide and wrap, and the count ``et - dt`` is
exact because a VOQ never holds more than ``IBUF_SLOTS`` cells.

Every read has its data the cycle after the read, and a read of an entry
written in the same cycle returns the old contents. Each stage therefore
forwards from the writes its read missed, listed with each stage below.

Enqueue pipeline
~~~~~~~~~~~~~~~~

E0 is the cycle of ``enq_valid``. It reads ``ER`` copy A and ``dt`` copy B at
``enq_voq`` and writes the descriptor of the slot.

E1 is the next cycle. It takes ``ER`` from the RAM, or from the enqueue
record E1 wrote in the previous cycle when that was the same VOQ. It takes
``dt`` from the dequeue in D1 this cycle, else from the one in D1 the previous
cycle, else from the RAM, always for the same VOQ. The count seen by E1 is
``c = et - dt``. Then:

* if ``c`` is at least 1, the old tail is still queued and the link RAM entry
  of the old tail gets the new slot;
* if ``c`` is 0, the VOQ is empty and the new slot is recorded as ``first``;
* the tail becomes the new slot and ``et`` grows by one, in both copies of
  ``ER``.

An enqueue to an empty VOQ never writes the link of the old tail, because
that slot may already belong to another VOQ.

Dequeue pipeline
~~~~~~~~~~~~~~~~

D0 is the cycle of ``deq_valid`` (or of an accepted flush). It reads ``ER``
copy B, ``dt`` copy A and ``HR`` at ``deq_voq``.

D1 is the next cycle. It takes ``dt`` from the dequeue D1 wrote in the
previous cycle when that was the same VOQ, else from the RAM. It takes ``ER``
from the enqueue E1 wrote in the previous cycle, else from the RAM. It takes
``HR`` from the operation in D2 this cycle, else from the ``HR`` written in
the previous cycle, else from the RAM. The head is ``first`` when
``use_first`` is set and the ``HR`` slot otherwise, and the count is
``c = et - dt``. D1 of a dequeue then:

* reads the descriptor of the head;
* reads the link of the head when ``c`` is at least 2, so the successor lands
  in D2;
* writes ``dt + 1`` into both copies of ``dt``.

D2 is the cycle after. It drives ``deq_valid``, ``deq_voq`` and ``deq_desc``
(the slot from a D1 register, the rest straight from the descriptor RAM), so
``IBUF_DEQ_LAT`` stays 2. It writes ``HR`` with the successor from the link
RAM when D1 saw ``c`` of at least 2, and with ``use_first`` set otherwise.

A dequeue of the same VOQ in the next cycle finds the successor in D2 and uses
the link RAM output directly, so back-to-back dequeues of one VOQ run at one a
cycle without a stall. The longest path runs from the link RAM output through
the forwarding multiplexer to the descriptor and link read addresses. Note
that ``deq_desc`` comes straight from the descriptor RAM output, so icred sees
it after the RAM's clock-to-output delay rather than from a flop.

Ordering in one cycle
~~~~~~~~~~~~~~~~~~~~~

When an enqueue in E1 and a dequeue or flush in D1 meet on one VOQ in the
same cycle, the dequeue counts first. E1 sees the ``dt`` that D1 writes in the
same cycle, and D1 does not see the enqueue in E1. A dequeue never needs the
cell that is in E1 in the same cycle, because ``nonempty`` shows that cell
only in the cycle E1 runs, so its dequeue reaches D1 one cycle later at the
earliest.

Example: VOQ 5 holds one cell in slot 12 and has ``use_first`` clear. A
dequeue of VOQ 5 is in D1 and an enqueue of slot 40 to VOQ 5 is in E1. D1 sees
``c = 1``, answers slot 12 and leaves ``use_first`` set for D2 to write. E1
sees the ``dt`` just written, ``c = 0``, records slot 40 as ``first`` and
writes no link. The next dequeue of VOQ 5 reaches D1 no earlier than the
following cycle, takes ``use_first`` forwarded from D2 and ``first`` forwarded
from the enqueue record written the cycle before, and answers slot 40.

Non-empty bitmap
~~~~~~~~~~~~~~~~

``nonempty`` must show an enqueue or dequeue of cycle ``t`` in cycle ``t+1``,
earlier than the count comes out of the RAM. Two flop bitmaps of ``NUM_VOQ``
bits are kept: ``nonempty`` and ``multi`` (more than one cell). A dequeue in
cycle ``t`` clears ``nonempty`` when ``multi`` is clear and no enqueue of the
same VOQ comes in that cycle. When ``multi`` is set, ``nonempty`` stays set
and ``multi`` is left set for the moment, and D1 in cycle ``t+1`` corrects
``multi`` from the exact count, ``c - 1`` plus an enqueue in E1, before the
operations of ``t+1`` are applied on top. ``nonempty`` needs no correction,
because it only ever falls when ``multi`` is exact. A dequeue of the same VOQ in
``t+1`` uses that exact count instead of the register. A flush clears both
bits.

Flush
~~~~~

A flush is accepted in a cycle without ``deq_valid`` and runs through the
dequeue pipeline. D1 finds the head and the count as for a dequeue, writes
``dt = et`` into both copies, clears the VOQ's ``over`` bit and pushes
``(head, count, class)`` onto the chain FIFO when the count is not zero. D2
writes ``HR`` with ``use_first`` set. The cells stay in the class occupancy
until the walker hands each slot to the free list, so the slot conservation
check (free slots plus class occupancy) holds in every cycle, and admission
never counts a slot as free before it is.

An enqueue of the flushed VOQ in an earlier cycle is flushed, and one in a
later cycle is kept. The walker feeds the chain to the free list one slot a
cycle and reads the link RAM only in cycles where D1 holds no dequeue, which
it knows from a D1 register.

``flush_ready`` is low while ``deq_valid`` is high, while the chain FIFO
(four entries) would be full with the flush in D1 counted, and while an
enqueue of the same VOQ is offered, and high in every other cycle. A dequeue
in D1 does not count against the FIFO, so with three chains queued and a
dequeue in D1 a flush is accepted at once. Note that ``flush_ready`` depends on
``deq_valid`` and ``enq_valid`` of the same cycle, so icred must not make
either depend on ``flush_ready``.

Reset
~~~~~

RAM contents are not reset and nothing sweeps them. Two flop bitmaps of
``NUM_VOQ`` bits, ``enq_known`` and ``deq_known``, are cleared by reset. E1
sets the enqueue bit of its VOQ when it writes ``ER``, and D1 sets the dequeue
bit when it writes ``dt``. Stage 1 reads an entry whose bit is clear as an
empty VOQ: zero totals and ``use_first`` set. The dequeue bit also covers
``HR``, which D2 writes one cycle after D1 sets the bit, because a D1 in the
next two cycles takes ``HR`` from the forwarding path and a later one finds it
in the RAM. ``free_valid`` is therefore offered in the first cycle after
reset, and the host port sees no delay.

Cell memory
~~~~~~~~~~~

Beat ``b`` of slot ``s`` is placed in column ``(b + s) mod BEATS_PER_CELL`` of
bank ``s / 256``. Rotating the column by the slot number spreads one-beat cells
over every column, so a seg write and two read streams meet in one macro only
when their slots agree in the low bits. Without the rotation every one-beat
cell would sit in column 0, and in the small build, which has one bank, a
column-0 read would always lose to the seg write. Two banks per column in the
small build would need 128-entry macros of 128 bits, which the PDK does not
have, and would double the macro area, so the small build keeps 16 macros of
256 x 128 bits (64 KB). The write data is the same for every column, so the
rotation costs only the column decode and a small add on the read data
select.

For example, in the small build slot 37 has its beat 0 in column 5 and its
beat 11 in column 0. With one-beat cells written, dequeued and read at one a
cycle, the unit testbench measures 100 reads per 100 cycles on both builds
(``make test-unit``).

Hazards and their checks
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - hazard
     - resolution
     - assertion
   * - back-to-back dequeue of one VOQ, head read missed the D2 write
     - forward from D2 (link RAM output) and from the last ``HR`` write
     - ``deq_has_cell`` (count at D1 is at least 1)
   * - enqueue and dequeue of one VOQ in one cycle, one cell queued
     - dequeue counts first, E1 takes ``dt`` from D1
     - ``enq_sees_deq``: same VOQ in E1 and D1 with ``c`` 1 at D1 gives
       ``c`` 0 at E1
   * - link of the tail written while D1 reads a link
     - D1 reads a link only with ``c`` of at least 2, never the tail
     - ``link_read_not_written``
   * - dequeue and walker on the link read port
     - walker waits for a cycle without a dequeue in D1
     - ``one_link_reader``
   * - ``nonempty`` ahead of the RAM count
     - ``multi`` bitmap, corrected from D1
     - ``nonempty_matches_deq``, ``nonempty_matches_enq``,
       ``multi_matches_enq``
   * - flush and dequeue in one cycle
     - flush not accepted with ``deq_valid``
     - ``flush_not_with_deq``
   * - chain FIFO full
     - ``flush_ready`` counts the flush in D1
     - ``chain_no_overflow``
   * - entry read before its first write since reset
     - ``enq_known`` and ``deq_known`` bitmaps
     - ``deq_has_cell``, ``multi_matches_enq`` (a stale count breaks them)
   * - count overflow
     - at most ``IBUF_SLOTS`` cells exist
     - ``enq_no_overflow``

Throughput
~~~~~~~~~~

Enqueue and dequeue each take one operation per cycle and never stall. A flush
waits for a cycle without a dequeue request. The dequeue of a long VOQ reads
the link RAM in every cycle, and the walker shares the port. The walker
frees one slot a cycle, and a flush waits while four flushed chains are still
queued for it.

Flops
~~~~~

By a count from the RTL (not a synthesis result), the large build keeps about
2,750 flop bits: 1,280 in the five bitmaps, about 180 in the two pipelines
and their forwarding registers and the sweep pointer, 120 in the chain FIFO
and walker, about 330 in the free list staging and prefetch, 540 in the read
data path, 44 in the class occupancy and about 250 in the admission
accounting (reserves in force, the two stages and the fields they last saw).

Egress grant table pipeline
---------------------------

egrant keeps four values per context: the grant edge ``G`` (14 bits, in
chunks), the chunks it holds ``H`` (``PCHUNK_CNT_W`` bits), the demand edge
``D`` and the sent edge (16 bits each). All four live in ``lfa_ram_1r1w``
register files. Flops keep only what the grant scheduler reads for every
context or node at once, a few bits per node, the class totals and the
pipeline registers. We group the tables by the stage that writes them, so that
every table has exactly one writer, and give each reader its own copy.

Two stages write context tables:

* The account stage (``lfa_egrant_account``) is the old commit stage. In one
  cycle it applies one event to the record ``{G, H}`` of one context: a grant
  commit (``G + 1``, ``H + 1``) or a chunk pass (``H - 1``). ``H`` is thus ``G
  - (E >> 2)``, the held chunks of the interface specification. It also keeps
  the ``grant_known`` bitmap and the per-node ``held3`` counts, and hands the
  old ``H`` to the class totals in ``lfa_egrant``.
* The VOQ_STATE stage (``lfa_egrant_vs``, the second stage of the VOQ_STATE
  pipeline) writes the record ``{sent, D}`` of one context when it takes a
  report of the current epoch.

The restart sequencer (``lfa_egrant_restart``) keeps its per-node state in
flops: the enable, ``sync``, ``busy`` (from the flush to the answer), the
epoch, the epoch the source reported, and the time of the last answer. It
classifies a VOQ_STATE ``restart`` in the second VOQ_STATE stage from these
alone. The message is a repeat when the node is synchronised and not busy,
its epoch is not ours, and less time than the smaller of ``GUARD_TIME`` and
the guard time in the message's ``demand`` and ``skip`` has passed since the
last answer. A VOQ_STATE without ``restart`` from an unsynchronised node
gets a GRANT ``restart`` only while the node is not busy. The GRANT queue
sends GRANT ``restart`` with epoch 0 and our ``GUARD_TIME`` in ``sent_edge``
and ``grant_edge``, and the answer (GRANT ``restart_ack``) with the current
class 3 edge and our ``STANDING`` in ``sent_edge``.

Restarts and the flushes of disabled peers wait in one round-robin queue
(``req`` and ``drop`` bits per node), and the sequencer runs one at a time. A
node is busy from its VOQ_STATE ``restart`` until the answer, and a busy node
always has its restart queued or running, because no later VOQ_STATE
``restart`` can start one for it. So when a VOQ_STATE ``restart`` reaches the
second stage in the cycle in which the idle sequencer picks the same node's
queued flush, the pick becomes a full restart. The flush of a restart also
does what the disable flush would have done. After a block disable every
enabled peer's flush is queued, and the flushes can last longer than
``GUARD_TIME``, so this meeting is common there.

Tables
~~~~~~

Depths are ``NUM_CTX``: 256 in the large build, 64 in the small build. The
wrapper places a 256-entry table on two ``fakeregfile_128x64`` macros and a
64-entry table on one ``fakeregfile_64x64``. The formal build (8 contexts)
keeps them in flops.

.. list-table::
   :header-rows: 1

   * - table
     - contents, width
     - written by
     - read by, read address issued in
   * - ``u_record_ram``
     - ``{G, H}``, 22 bits
     - account stage
     - account stage, in the pick cycle (``pick_ctx``, or ``free_i.ctx`` when
       a free arrives)
   * - ``u_vs_edge_ram``
     - ``G``, 14 bits (copy)
     - account stage
     - VOQ_STATE stage, in the accept cycle
   * - ``u_queue_edge_ram``
     - ``G``, 14 bits (copy)
     - account stage
     - GRANT queue, in its select cycle
   * - ``u_queue_sent_ram``
     - ``sent``, 16 bits (copy)
     - VOQ_STATE stage
     - GRANT queue, in its select cycle
   * - ``u_owner_held_ram``
     - ``H``, 8 bits (copy)
     - account stage
     - owner cache, in its fetch cycle
   * - ``u_vs_ram``
     - ``{sent, D}``, 32 bits
     - VOQ_STATE stage
     - VOQ_STATE stage, in the accept cycle
   * - ``u_demand_ram``
     - ``D``, 16 bits (copy)
     - VOQ_STATE stage
     - account stage, in the pick cycle

Every read address is issued one cycle before the data is used, and data is
used only in the cycle after its read enable. That is the cycle in which the
RAM returns it, so no read result is held in a register.

A restart clear used to write the four contexts of a peer in one cycle. The
tables are not written at all now. Two bitmaps say whether a context's
records hold data since the last clear: ``grant_known`` (set by every account
write) and ``sent_known`` (set by every VOQ_STATE write). A clear drops the
peer's four bits of each, and a reader that finds its bit low takes the
record as zero. The clear also drops the peer's four hungry bits and zeroes
its ``held3``, so no context of a restarted flow is picked before a
VOQ_STATE of the new epoch raises its demand (class 3 gets its standing
chunks from the restart itself, or later from the standing rule, see spare
chunks below). The known bits also make an initialisation
sweep after reset unnecessary.

Stages and forwarding
~~~~~~~~~~~~~~~~~~~~~

Each table write is also kept for one cycle in a forwarding register of its
writer (``acct_wr_q`` for ``{G, H}``, ``vs_wr_q`` for ``{sent, D}``). A read
issued in cycle ``t`` sees, in cycle ``t + 1``:

1. the write of the same context made in cycle ``t + 1`` itself, where the
   reader needs it in that cycle (taken combinationally from the writer),
2. else the forwarding register, which holds the write of cycle ``t`` that
   the RAM does not yet return,
3. else the RAM, or zero when the context's known bit is low.

.. list-table::
   :header-rows: 1

   * - reader
     - value
     - same-cycle write taken
     - forwarding register taken
   * - account stage
     - ``{G, H}``
     - none needed (the stage is the writer)
     - ``acct_wr_q``
   * - account stage
     - ``D``
     - VOQ_STATE write of the same context
     - ``vs_wr_q``
   * - VOQ_STATE stage
     - ``{sent, D}``
     - none needed (the stage is the writer)
     - ``vs_wr_q``
   * - VOQ_STATE stage
     - ``G``
     - account commit of the same context
     - ``acct_wr_q``
   * - GRANT queue
     - ``G``
     - account commit of the same context
     - ``acct_wr_q``
   * - GRANT queue
     - ``sent``
     - VOQ_STATE update of the same context in the select cycle
     - the update's ``sent``, taken in the select cycle
   * - owner cache
     - ``H``
     - account write of the same context
     - ``acct_wr_q``

The hungry bit of a context (``D`` above ``4G``) is written by both stages.
When a VOQ_STATE and a commit meet on one context in one cycle, each stage
has the other's new value through the first rule, so both compute the same
bit.

Picks and frees
~~~~~~~~~~~~~~~

The pick stage is unchanged: it reads only the flop bitmaps and makes one
decision per cycle, and the committing context is never picked again in the
next cycle. The record read of the pick is issued with ``pick_ctx``, so the
account stage has ``{G, H}`` and ``D`` when the commit lands.

A chunk pass from rob needs the same record port. rob raises at most one pass
per cycle and egrant takes it always, so the pass has priority: in a cycle in
which ``pass_valid`` is high no pick is made and the read is issued for the
passed context instead. The registered pass then reaches the account stage
alone. Every pass follows a grant of its chunk, so grants can still be made in
at least every other cycle. That is more than the pacer allows and more than
the egress drains (one cell per cycle, so at most one chunk per four cycles).
A free does not touch the record. The free chunk list and the pacer take it
in the cycle after it arrives.

We split the pass from the free because rob keeps the space of a chunk until
its last cell has been read out for the port, which can be long after ``E``
passed it while ``tready`` is low. If ``H`` only fell at the free, a class 3
owner stopped by the host in the last cell of its standing chunk would get no
renewal, and its packet would be cut by the owner idle timeout.

Standing credit and class totals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The standing rule needs ``H < STANDING`` for the class 3 context of every node
in one cycle. Because ``H`` falls at the pass, this is the rule ``G - (E >> 2)
< STANDING`` of the specification. Each node keeps ``held3`` in flops, the
class 3 ``H`` saturated at 7 (3 bits). The account stage writes it with every
change of a class 3 ``H``, and a clear zeroes it. ``STANDING`` is at most 7,
so ``held3 < STANDING`` equals ``H < STANDING`` for any value of the register,
also right after software changes it.

Each node also keeps a ``standing_full`` bit, which tells a renewal from a
first standing chunk. The account stage sets it when a class 3 commit brings
``G`` to ``STANDING``, and a clear drops it. Once it is set, ``G`` has
passed ``STANDING`` since the restart, so ``H < STANDING`` means that a
chunk was passed and the grant renews it. The bit stays set when ``G`` wraps.

``class_held[c]`` and the class 3 extra count are updated in the account
cycle from the old ``H`` of the record. A pass and a commit never share the
stage.

The extra count compares ``H`` with a per-node copy of ``STANDING``
(``standing_held``) rather than with the register. Software writes
``STANDING`` only while the block is disabled, but class 3 chunks counted
under the old value can still be held then, until the flush or the egress
passes them. The account stage copies the register only while the node holds
no class 3 chunk and no class 3 commit of the node is in the stage, so every
chunk leaves the count under the value it entered it with. For example, a
context holding 5 chunks with ``STANDING`` 3 counts 2 extra chunks. If
``STANDING`` is then written 1, its passes still compare with 3 and take off
exactly 2, and the copy moves to 1 once the context holds nothing.

Owner cache
~~~~~~~~~~~

The pool of the contexts that do not own the egress of class ``c`` is
``CLASS_POOL[c]`` less the reserve, minus the chunks of the class not held by
the owner, so it needs the owner's ``H``. The reserve is ``OWNER_RESERVE``,
raised to 1 while the class has an owner. For class 3 it is 1 while
``STANDING`` is 0 and the class has an owner, and 0 otherwise, and the chunks
counted are those beyond the standing credit. Each of the four classes keeps
the owner's ``H`` in a register while its owner holds the egress. When
``owner_node[c]`` or ``owner_valid[c]`` changes, the entry is marked stale and
a fetch reads ``u_owner_held_ram`` (one fetch per cycle, lowest class first).
While the entry is fresh, every account write of the owner's context updates
it. While it is stale, the pool flags count the owner's chunks as other
chunks, which only holds the other contexts back for the two or three cycles
of the fetch. A fetch whose owner changed again before it returns is dropped
and issued again. A fresh entry of 0 marks an owner that needs its next chunk
(see spare chunks below).

Spare chunks
~~~~~~~~~~~~

The free chunk list keeps registered flags for more than ``SPARE_CHUNKS``
(12) free chunks, discounting the take in flight like its other flags. While
``spare_on_q`` is set, every pick needs them except a standing renewal
(``standing_full`` set) and an owner's next chunk, which is the pick of an
owner whose fresh ``H`` is 0 (for class 3, ``held3`` of the owner node is
0). The standing chunks of a restart need them as well. The restart sequencer
places its chunks only while the spare flags allow, and otherwise answers at
once with the edge it has reached, which may be 0. The standing rule then
requests the rest for the node like any other class 3 pick that needs the
spare, and each grant goes out as an ordinary GRANT, which the source takes
because its edge is newer. ``spare_on_q`` is set while the pools and the standing credit of the
enabled peers come within 8 chunks of ``ROB_CHUNKS``. It is computed in two
register stages from the configuration, which is static.

The numbers are counted as follows. A chunk that is no longer held but still
has cells in rob's egress queues or a free in flight takes space outside
every pool and standing credit. The queues hold six entries, and the free
reaches the list two cycles after the pop, so there are at most 8 such
chunks. With 8 chunks of room in the configuration they always fit. Without
it, each of the four owners can take one next chunk before its earlier one
is passed while the spare is kept back, so at the worst 8 + 4 chunks are
taken from the spare.

GRANT queue
~~~~~~~~~~~

The queue selects the next pending context as before and issues the reads of
``u_queue_edge_ram`` and ``u_queue_sent_ram``. The message is built in the
next cycle from the data (``sent_edge`` reads 0 while ``sent_known`` of the
context is clear) and
goes to the output register, or into a one-entry skid register when ltx holds
the output. A new select is made only when the skid register will be empty
in the next cycle, so one GRANT per cycle still leaves when ltx takes one
per cycle.

Nothing built for a peer before it is disabled (``CTRL.enable`` or its bit
in ``PEER_MASK`` clear) may leave after it is enabled again. The select
therefore takes only pending bits of peers that the registers of this cycle
enable, and for a context also only while its node is live, so a disabled or
unsynchronised peer gets no GRANT of a flow. A message for a disabled peer
in the read stage, the skid register or the output register is dropped at
the next clock edge. ltx takes no GRANT for a disabled peer from the first
cycle in which ``cfg`` shows the change, so the valid may fall a cycle later
without breaking a transfer. The pending bits of the peer are cleared one
cycle after that, when the node flags follow the registers.

Free chunk list
~~~~~~~~~~~~~~~

Chunks that were never used since reset are handed out from a counter, so
the list needs no initialisation. A freed chunk goes into a two-entry buffer
and, when the buffer is full, into ``u_list_ram`` (``ROB_CHUNKS`` entries of
``PCHUNK_W`` bits, one ``fakeregfile_128x64`` in the large build). The
register file refills the buffer one read ahead: whenever it holds chunks,
the buffer and the read in flight hold two between them, so a take always
finds a chunk in the buffer. Chunks are interchangeable, so the order in
which they come back does not matter.

Source cap
~~~~~~~~~~

A grant to a source sets its capped bit, which the pick reads for every
node, and queues the node with the time its cap ends, ``SOURCE_CAP - 2``
cycles later (the commit cycle itself is masked in the pick, as before). All
grants hold for the same time and come at most one per cycle, so the caps
end in queue order and only the head of the queue is compared with the
clock. The queue sits in ``u_cap_ram`` (``NUM_NODES`` entries of node and
end time) behind a two-entry head buffer refilled one read ahead, like the
free chunk list, and a node has at most one entry because a capped node is
not granted. The clock runs only while a cap is pending. If software lowers
``SOURCE_CAP`` while caps are pending, a later cap can end behind an earlier
one, which only delays that source.

Hazards
~~~~~~~

The forwarding assertions compare each value a stage uses with a
simulation-only copy of the last word written per context, so they check the
RAM read and the forwarding together.

.. list-table::
   :header-rows: 1

   * - case
     - resolution
     - assertion
   * - a VOQ_STATE and a commit of one context in one cycle
     - each stage takes the other's new value (rule 1)
     - ``a_eg_vs_commit_agree``: both hungry bits are equal
   * - a VOQ_STATE read in the cycle of a commit of its context
     - ``acct_wr_q`` forwarded
     - ``a_vs_edge_forward``: the ``G`` the stage uses equals the last one
       written
   * - a commit read in the cycle of a VOQ_STATE write of its context
     - ``vs_wr_q`` forwarded
     - ``a_acct_demand_forward``: the ``D`` the commit uses equals the last
       one written
   * - two VOQ_STATEs of one context in consecutive cycles
     - ``vs_wr_q`` forwarded
     - ``a_vs_forward``: the ``{sent, D}`` the stage uses equals the last one
       written
   * - a chunk freed and re-allocated to one context in consecutive cycles,
       two frees of one context, a commit and then a free
     - ``acct_wr_q`` forwarded
     - ``a_acct_forward``: the record the stage starts from equals the last
       one written
   * - a free and a commit of one context in one cycle
     - cannot happen: the free suppresses the pick of its cycle
     - ``a_acct_single``: at most one event in the account stage
   * - a clear meeting a commit, a free or a VOQ_STATE of the same peer
     - the peer is not live from its flush to the end of its restart, so
       nothing of it is picked or accepted, and rob has freed its chunks
       before the drain time starts. No forwarding register can then hold
       the peer at the clear.
     - ``a_eg_clear_quiet`` (covers commits, frees and VOQ_STATE writes)
   * - a lost grant whose resync races a new grant
     - the answer and the commit both mark the context pending, and a
       message built in the cycle of a commit takes the new ``G``. The queue
       keeps its messages in order, so the source never sees ``G`` go back.
     - ``a_queue_edge_forward``: the ``G`` of a message equals the last one
       written
   * - an owner change while its fetch is in flight
     - the fetch is dropped and issued again
     - ``a_owner_fresh_ctx``: a fresh entry equals the last count written
       for the current owner
   * - a cap ending while its entry is still in the register file
     - the read ahead keeps the head in the buffer whenever the queue holds
       entries
     - ``a_cap_head_visible``
   * - a take while the freed chunks are still in the register file
     - the read ahead keeps two chunks in the buffer and in flight
     - ``a_pool_read_ahead``, ``a_pool_buffer_ready``
   * - read data used without a read in the cycle before
     - each consumer's valid is its registered read enable
     - ``a_acct_read`` (the stage's context is the one read). The queue and
       owner fetch use the registered read enable as their valid.

Submodules
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lfa_egrant``
     - input registers, commit register, source cap, class counters, hungry
       and known bitmaps, wiring
   * - ``lfa_egrant_pick``
     - class pool flags, owner reserves, request bitmaps, the three round
       robins and the pick
   * - ``lfa_egrant_vs``
     - VOQ_STATE stages, ``u_vs_ram``, ``u_vs_edge_ram``, rob edge output
   * - ``lfa_egrant_account``
     - account stage, ``u_record_ram``, ``u_demand_ram``, class totals,
       ``held3``, ``grant_known``, alloc output
   * - ``lfa_egrant_owner``
     - owner cache and fetch for the four classes, ``u_owner_held_ram``
   * - ``lfa_egrant_queue``
     - GRANT queue, ``u_queue_edge_ram``, ``u_queue_sent_ram``, skid
       register
   * - ``lfa_egrant_pool``
     - free chunk list and its spare flags, ``u_list_ram``
   * - ``lfa_egrant_cap``
     - source cap, ``u_cap_ram``
   * - ``lfa_egrant_restart``, ``_pacer``, ``_rr``
     - unchanged

Flop bits
~~~~~~~~~

In the large build the per-context flop arrays held 9,728 bits (``G``
3,584, ``D`` 4,096, ``H`` 2,048), the free chunk list another 896 and the
per-node source cap timers 1,280. All of them now sit in register files. From
the widths above we expect about 4,200 flop bits to stay in the unit: the
hungry, ``sent_known`` and ``grant_known`` bitmaps (768), ``held3`` (192),
the capped bits (64), the restart state (about 2,100, of which 1,280 are the
per-node answer times), the GRANT queue's pending bits (384) and about 700
bits of pipeline registers. The answer times of the restart guard are the one
per-node table left in flops.

Tests
~~~~~

The unit testbench runs directed phases after its random ones. Its rob model
reports a pass when it releases a chunk and the free when a queue of six
entries reads the chunk out, and the directed phases can stall that queue.
Each is checked by the testbench's reference model (grant reasons, pools,
chunk numbers, edges to rob, GRANT edges never going back and never beyond the
placed edge) and by an end condition of its own.

.. list-table::
   :header-rows: 1

   * - phase
     - stimulus
     - end condition
   * - ``vs_commit``
     - a VOQ_STATE of one class 0 context in every cycle while it is granted
       every other cycle, the demand moving a chunk per report and, in every
       other round, repeating
     - ``G`` equals the demand in chunks, no more and no less
   * - ``free_realloc``
     - class 3 beyond its standing credit, each chunk freed as soon as rob
       holds it while new grants land
     - once demand is met, exactly ``STANDING`` chunks are held
   * - ``clear_race``
     - a source restarts while its contexts are hungry and waiting for pool
       room, with reports of the old epoch and frees in flight
     - nothing of classes 0 to 2 is granted before a report of the new
       epoch, and grants then start from chunk 0
   * - ``grant_loss``
     - 30% of GRANTs lost while resyncs race new grants and ltx takes a
       GRANT in half of the cycles
     - after one more resync per context every source holds the placed
       ``G``
   * - ``source_cap``
     - one source with far more demand than its cap of 9 cycles allows, its
       chunks freed at once
     - grants at least 9 cycles apart (checked by the model), and 98 to 101
       of them in 900 cycles
   * - ``owner_reserve_zero``
     - ``OWNER_RESERVE`` 0, ``CLASS_POOL[0]`` 2. The class 0 owner has
       passed its chunks, another source asks for 8 cells, then the owner
       asks for 40
     - the other source holds 1 chunk, and the owner's ``G`` rises by one
       after each pass
   * - ``standing_zero``
     - ``STANDING`` 0, ``CLASS_POOL[3]`` 2. The class 3 owner holds a
       chunk, two other sources ask for 12 cells, the port stalls
     - the other sources hold 1 chunk together, and the owner's ``G`` rises
       by one after each pass
   * - ``renew_stalled``
     - ``STANDING`` 1, another source holds the whole ``CLASS_POOL[3]``. The
       owner passes its chunks while the port stalls, so rob keeps them
     - the owner's ``G`` rises by one after each pass, with its passed
       chunks still in rob
   * - ``spare_owner``
     - ``CLASS_POOL[0]`` as large as the buffer. Another source asks for
       more than the buffer, then the owner asks while the port stalls
     - the other source stops with ``SPARE_CHUNKS`` chunks free, and the
       owner's ``G`` rises by one after each pass
   * - ``spare_restart``
     - pools and ``STANDING`` 7 add up to the buffer with three peers. The
       class 0 owner holds its last chunk, another source fills the pool up
       to the spare, then the third peer is enabled, and the owner passes
       six chunks while the port stalls
     - the new peer adopts edge 0 and nothing enters the spare, the owner's
       ``G`` rises by one after each pass, and once the other source's
       chunks are freed the new peer holds edge 7 from later GRANTs
   * - ``disable_held``, ``peer_clear_held``
     - ltx holds the GRANT output with GRANTs of two classes of one peer at
       the output, in the skid register and pending. The block, or that
       peer, is disabled, and enabled again after ``GUARD_TIME`` + 50
       cycles
     - after the enable the peer gets only GRANT ``restart`` and the answer
       until it is synchronised (checked by the model)
   * - ``restart_at_pick``
     - ``DRAIN_TIME`` 500. Peer n is cleared in ``PEER_MASK`` and peer m two
       cycles later, and m is set again. Its VOQ_STATE ``restart`` reaches
       the restart stage at offsets -3 to +3 from the pick of m's flush
     - m is answered and synchronised at every offset, and offset 0 meets
       the pick
   * - ``standing_write``
     - a class 3 context holds 2 chunks beyond ``STANDING``. The block is
       disabled, ``STANDING`` is written 3 to 1 (and 1 to 3) a few cycles
       later, and the flush passes the chunks
     - after the restart the context is granted the whole
       ``CLASS_POOL[3]`` beyond the new standing credit, and
       ``a_eg_held_total`` holds

Reorder buffer table pipeline
-----------------------------

lfa_rob keeps its per-context and per-chunk tables in ``lfa_ram_1r1w``
register files. Flops hold only what the arbiter, the sweep or the header
check reads in parallel: the chunk table (a content match), the slot states,
and bitmaps of one bit per context, chunk or slot. Every table has exactly one
write port, driven by one pipeline stage, and a second reader gets its own
copy that the same stage writes.

The per-context head and tail pointers and the chunk links of the earlier
design are gone rather than moved. egrant grants the chunks of a context in
chunk-number order and rob frees them only after ``E`` has passed them, so the
head chunk of context ``x`` is the chunk-table entry that matches
``(x, E >> 2)``, and the chunk after it matches ``(x, (E >> 2) + 1)``. A
bitmap with one bit per slot marks the slot that holds ``E`` of its context
(the expected-slot map, ``exp``). With it the release finds the head chunk and
``E`` itself from the chunk table, so only the header check reads ``E`` from a
table.

The flop tables (chunk table, slot states, expected slots, missing heads and
ready bits) sit in ``lfa_rob_table``. It collects the writes of the header
check, the write streams, the sweep, the returned slots, the release, the
grant, the free and the restart flush, and gives each table its own clock gate.

Tables
~~~~~~

Sizes are for the large build (256 contexts, 128 chunks, 512 slots). The
wrapper puts every table of 32 entries or more on register-file macros, so
the small build maps the same tables onto 64x64 and 32x46 macros, and the
formal build (8 contexts, 4 chunks) keeps them in flops behind the wrapper.

.. list-table::
   :header-rows: 1

   * - table
     - entries x bits
     - macros (large)
     - written by
     - read by
   * - ``E``
     - 256 x 16
     - 2 x fakeregfile_128x64
     - commit stage B
     - header pick stage P
   * - arrival evidence ``EVA`` (two copies)
     - 256 x 16
     - 2 x 2 x fakeregfile_128x64
     - header check stage H
     - P (read-modify-write), sweep stage V0
   * - sent-edge evidence ``EVS`` (two copies)
     - 256 x 16
     - 2 x 2 x fakeregfile_128x64
     - edge stage E1
     - edge arrival (read-modify-write), sweep stage V0
   * - bytes used per chunk (two copies)
     - 128 x 11
     - 2 x fakeregfile_128x64
     - header check stage H
     - P (read-modify-write), chunk free
   * - loss stamp per chunk
     - 128 x 22
     - 1 x fakeregfile_128x64
     - sweep stage V1
     - sweep stage V0
   * - slot descriptor (length, first, last, aborted)
     - 512 x 11
     - 4 x fakeregfile_128x64
     - header check stage H
     - release stage A

The evidence edge that the earlier design kept as one value per context is
split into the arrival half (largest accepted ``seq + 1``) and the sent-edge
half (largest sent edge from VOQ_STATE), so each half has one writer. A
context waits on evidence when ``E`` is below either half.

Reset and a restart flush must leave ``E`` and both evidence halves at zero,
but their writers keep running for other contexts. Each of these three tables
therefore has a cleared flag per entry, set by reset and by the flush, which
makes the entry read as zero until its writer writes it. The tables need no
initialisation sweep, and the flush needs no write port. Bytes used are
handled the same way by a fresh flag per chunk that the grant sets.

Flops that stay:

.. list-table::
   :header-rows: 1

   * - state
     - bits (large)
     - read by
   * - chunk table: valid, context, chunk number
     - 128 x 23
     - five matches a cycle (pick, edge, release, commit, flush)
   * - slot state
     - 512 x 3
     - header check, commit, sweep, edge and free in one cycle
   * - ``exp``
     - 512
     - release, sweep, write streams, flush
   * - ``ready``, head missing ``hm``
     - 2 x 256
     - arbiter, grant
   * - cleared flags of ``E``, ``EVA``, ``EVS``
     - 3 x 256
     - P, H, V1, E1
   * - stamped and fresh flags
     - 2 x 128
     - sweep, H, free
   * - owners, idle timers, queues, pipeline registers
     - about 2,000
     - control and datapath

Counted from the sizes above, rob holds about 8,600 flop bits in the large
build, against about 20,000 in the earlier design, which kept ``E``, ``EV``,
head, tail, links and bytes used in flops. These are estimates from the
widths, not a count from ``make synth``.

Expected-slot map
~~~~~~~~~~~~~~~~~

``exp[s]`` is set when slot ``s`` holds ``E`` of the context that owns its
chunk. A context has at most one set bit, and none while its head chunk has
not been granted yet (``hm`` set). A write stream that completes slot ``s``
sets ``ready`` of its context when ``exp[s]`` is set, and so does a returned
slot. The commit moves the bit to the next slot of the chunk, or to slot 0 of
the next chunk when that chunk is in the chunk table or is granted in the
same cycle. Otherwise it sets ``hm``, and the grant of the next chunk to a
context with ``hm`` set puts the bit on that chunk's slot 0 and clears ``hm``.
A chunk free clears the four bits of its slots. Reset and the reset step of a
flush set ``hm`` and clear ``ready``.

Release pipeline
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - A
     - the arbiter picks a ready context; the chunk table entry of that
       context with a bit in ``exp`` is its head chunk, the bit gives the slot,
       and ``E`` is the chunk number with the slot index; read the slot
       descriptor
   * - B
     - commit with the current slot state: push the cell, a null beat or
       nothing, write ``E + 1``, move ``exp``, compute ``ready``

This is the same two-stage pipeline as before, so the throughput and the
class-3 latency do not change: a class is busy while its decision is in B, and
decisions of different classes go every cycle. The release reads no table
for ``E``, so ``E`` needs no second copy and no forwarding on this path.

Egress queues and class 3
~~~~~~~~~~~~~~~~~~~~~~~~~

A committed cell waits in ``lfa_rob_out`` until the beat reader has read it
from the cell memory. The commit of a chunk's last slot is reported to egrant
at once as a pass, and the read-out of that slot as the free. Class 3 has its
own queue of two entries and classes 0 to 2 share a queue of four. Each queue
keeps its entries in commit order, and every entry (a cell, a null beat or a
chunk free alone) goes into the queue of its own class. The reader chooses a
queue only when it starts a cell. It takes the head of the class 3 queue when
there is one, otherwise the head of the lower queue, and it reads a started
cell to its last beat.

The arbiter still chooses the class first. A class 3 decision goes when the
class 3 queue has an entry free, and a class 0 to 2 decision when the lower
queue has an entry free beyond the cell in B. When the chosen class is busy
or its queue is full, nothing is committed in that cycle, so a lower class
never goes ahead because the class 3 queue is full.

For example, the host holds ``tready`` low while classes 0 to 2 fill their
queue with four full cells L0 to L3, and the reader has put the first beats
of L0 into the output FIFO. A class 3 cell C that is committed now leaves
right after the last beat of L0, ahead of L1, L2 and L3. With ``tready``
high, a committed class 3 cell waits for at most the rest of one lower cell
(seven beats in the large build, fifteen in the small one) and the four beats
of the output FIFO, which is ``BEATS_PER_CELL + 3`` beats. The reader runs up
to four beats ahead of the port, so these beats can belong to two full lower
cells, or to five one-beat cells.

The host port rules are kept. A class always uses one queue, so the packets
of a class stay whole and in order, and a class 3 cell enters an open lower
packet only at a cell boundary, with its own ``tid``. All cells of a context
go through one queue, so its chunks are still freed in order. The restart
flush pushes the null beat that ends an open packet into the queue of that
packet's class and waits for room there. From the cycle after its request
the flush holds the arbiter, so nothing is committed while it waits for both
queues to empty, and they drain at the port rate.

Write streams
~~~~~~~~~~~~~

Each write stream from lrx enters a queue of three beats in
``lfa_rob_arrive``. A first beat enters only in a cycle in which its header
is picked for the header check, one header a cycle for both streams, class 3
first and otherwise alternating. The check result (accept or drop, slot,
last beat index and context) goes into a second queue of the stream one
cycle later. The head beat leaves the beat queue when its cell's result is
known and, for an accepted cell, the cell memory takes the write. A dropped
cell leaves one beat a cycle without a write.

A first beat taken in cycle ``t`` is checked in ``t + 1`` and written in
``t + 2`` at the earliest, and the check overlaps the writes of the cell
before it. With two beats in the queue and one free entry, the
stream takes a beat in every cycle in which the write goes through, so a
two-beat cell takes two cycles of a stream. ``rxs_ready`` comes from the
queue count alone and never from the cell memory grant.

The cell memory has one macro per column and bank, and beat ``b`` of slot
``s`` is placed in column ``(b + s) mod BEATS_PER_CELL``, as in the ingress
buffer. Without the rotation, a stream that writes two-beat cells at the
egress rate falls into step with the reader, and the two keep meeting in
one column. The egress read always wins its macro. When both
streams want one macro, a class 3 cell wins, and otherwise the streams take
turns. The table below lists what a stream holds.

.. list-table::
   :header-rows: 1

   * - register
     - contents
   * - beat queue (3 entries)
     - data, first and last flags
   * - result queue (3 entries)
     - accept, slot, last beat index and context of a checked cell, from
       its check until its last beat leaves
   * - beat index
     - position of the head beat in its cell

A restart flush waits while the result queue of either stream holds an
accepted cell of the flushed source.

Header check
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - P
     - pick one header of the two streams; chunk-table match for
       ``(context, seq >> 2)``; read ``E``, ``EVA`` (copy 0) and bytes used
       (copy 0) of the matched chunk
   * - H
     - window, epoch, hit and slot checks against the current chunk table and
       slot state; on accept write the slot descriptor, ``EVA`` (both copies)
       and bytes used (both copies)

``E`` read in P misses a commit in the same cycle, so H takes the commit's
write of the cycle before when the context matches. H forwards its own last
``EVA`` and bytes-used writes to the next header in the same way.

Edges and the loss sweep
~~~~~~~~~~~~~~~~~~~~~~~~

A VOQ_STATE edge reads ``EVS`` in its arrival cycle and writes
``max(EVS, sent)`` in E1, forwarding its own write of the cycle before. The
returned-slot logic is unchanged (chunk match in E1, slot marks in E2).

The sweep visits one chunk per cycle instead of one context. In V0 it reads
the chunk's stamp and the two evidence halves of the context in the chunk
table. In V1 it takes the chunk's ``exp`` bit, so ``E`` is the chunk number
with the bit's index. It checks that the chunk still belongs to that context,
takes the evidence writes of the cycle before, and marks the slot lost when it
is empty, below the evidence and has waited for ``LOSS_TIMEOUT``. A chunk
without an ``exp`` bit is skipped. Every visit sets the chunk's stamped flag to
whether the context is waiting (writing the stamp when the flag rises or the
slot index changed), and the grant clears it. A round is 128 cycles in the
large build and 32 in the small one, so the timeout still fires within
``LOSS_TIMEOUT + 2 x NUM_NODES x 4`` cycles.

Flush
~~~~~

The flush finds the source's chunks by a find-first over the chunk table
(valid entries of the context under work) instead of a list, counts the
unreleased arrived slots of each (an arrived slot below the chunk's ``exp``
bit has been released) and frees it. Its reset step takes one cycle per class
and sets the cleared flags of ``E``, ``EVA`` and ``EVS``, sets ``hm`` and
clears ``ready``.

Hazards
~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - resolution
     - checked by
   * - both write streams complete cells of one context while the commit
       releases its head cell
     - ``ready`` is set from ``exp`` of each completed slot; the commit
       overrides with the next slot's state including this cycle's
       completions
     - ``a_ready_exact``; unit test of both streams with skews 0 to 7
   * - the commit moves ``E`` out of its chunk in the cycle that egrant grants
       the next chunk of that context
     - the commit takes the grant as its next chunk and sets ``exp`` on its
       slot 0
     - ``a_next_in_order``, ``a_alloc_head_clash``; unit test of grant skews
       0 to 39
   * - a chunk freed and granted again to the same context in the next cycle
     - the free cleared ``exp`` and the slot states; the grant clears the
       stamped flag and sets the fresh flag
     - ``a_alloc_unused``, ``a_alloc_in_order``; unit test with one chunk
   * - ``E`` read in P while B writes it
     - forward B's write of the cycle before into H
     - ``a_e_current`` against a reference copy
   * - the loss sweep and an arrival on one slot in one cycle
     - the accept stage sees the sweep's mark
     - unit test at offsets -4 to +4
   * - the sweep's evidence read missing a write of the cycle before
     - forward from the writer stages
     - ``a_sweep_evidence``, ``a_sweep_sent``, ``a_loss_not_early``
   * - a VOQ_STATE return and a commit of the same context in one cycle
     - ``ready`` from the returned slot's ``exp`` bit; the commit overrides
     - unit test of return skews 0 to 23
   * - a chunk free and an accept into that chunk in one cycle
     - cannot happen: every slot of a freed chunk is settled
     - ``a_free_no_accept``
   * - a restart flush and an arrival of that source
     - the source is pending from the request on, and arrivals drop as
       restart; a cell accepted before is discarded by the flush
     - unit test at skews -4 to +4

Ingress credit table pipeline
-----------------------------

lfa_icred keeps every per-VOQ counter and edge in ``lfa_ram_1r1w`` register
files. Each table has one owning stage, which is its only writer. A stage that
reads another stage's table gets its own copy, written by the owner through the
same write port, so every macro sees one read and one write a cycle at most.
The scheduler never reads a RAM. It works from per-VOQ bitmaps in flops that
the owning stages keep exact.

Sequence numbers are assigned when a pick reaches the pick stage (P2 below),
not when the cell is handed to ltx. The number waits in a two-entry queue and
joins the descriptor when ibuf answers, which is one cycle after P2 as long as
``IBUF_DEQ_LAT`` is at least 2. A cell dropped after its pick (its destination
lost sync or was disabled) leaves a hole in the numbers, but only in a flow
whose counters are zeroed by the restart or disable that follows before
anything else is sent.

The sent edge of a VOQ_STATE still counts only cells handed to ltx, because
the destination takes a sent edge above ``E`` as evidence for its loss timeout,
and a lower-class cell can wait in icred's output queue for as long as higher
classes keep ltx busy. When R builds a report it asks the commit stage for the
oldest numbered cell of the VOQ that is still inside icred. The cells of one
VOQ sit in one output queue and, younger, in the number queue, both in pick
order, so the first match in those six entries is the oldest. Its number is
the sent edge. With no such cell the sent edge is the cell P2 numbers in that
cycle, or else ``dseq``.

Tables
~~~~~~

``NUM_VOQ`` is 256 in the large build and 64 in the small one. The wrapper
puts each 256-entry copy on two ``fakeregfile_128x64`` macros and each
64-entry copy on one ``fakeregfile_64x64``. The eight-entry tables of the
formal build stay in flops.

.. list-table::
   :header-rows: 1

   * - table
     - fields (bits)
     - owner
     - copies read by
   * - enqueue total
     - cells enqueued, modulo 2^11 (``IBUF_CNT_W``)
     - enqueue stage E (``lfa_icred_enq``)
     - E, P, R
   * - pick word
     - next sequence number ``dseq`` (16), cells dequeued modulo 2^11
     - pick stage P (``lfa_icred_pick``)
     - P, G, R
   * - grant edge
     - grant edge in chunks (14)
     - grant stage G (``lfa_icred_grant``)
     - G, P
   * - report word
     - last reported demand (16), start of the last returned range
       ``ret_skip`` (16), deferred repeat ``repeat_pend`` (1), idle stamp
       (13 large, 11 small)
     - report stage R (``lfa_icred_report``)
     - R

The cells of a VOQ still in ibuf are the enqueue total minus the dequeue
total, and its demand edge is ``dseq`` plus that count. Nine copies give 18
macros in the large build.

Flop bitmaps, one entry per VOQ:

.. list-table::
   :header-rows: 1

   * - bitmap
     - meaning
     - written by
   * - ``avail`` (2 bits)
     - cells in ibuf not yet through P2, saturating at 3
     - P2 (exact), enqueue (plus one)
   * - ``cred`` (2 bits)
     - cells of credit left after the last P2, saturating at 3
     - P2, G, restart, adopt and disable
   * - ``open``, ``drop``
     - packet open at the commit, rest of a cut packet to drop
     - commit, restart, adopt and disable
   * - ``vs_pend``, ``chk``
     - report due, demand edge to be checked
     - P2, G, enqueue, R
   * - ``heard``
     - a GRANT has confirmed the VOQ's ``dseq`` as the destination's sent
       edge
     - P2 (clears when ``dseq`` moves), G (sets), restart, adopt and
       disable (set)
   * - ``ret_open``
     - ``dseq`` was last moved by a credit return
     - P2 (sets on a return, clears on any other move of ``dseq``),
       restart, adopt and disable (clear)
   * - zero flags
     - the entry reads as zero: enqueue total, pick word, ``dseq`` alone,
       grant edge, reported demand
     - reset and destination-wide changes set them, the owner's write clears
       its own

Per destination we keep the peer enable, ``sync``, the epoch, the restart
request, the guard time and its stamp, a count of cells between pick and
commit, and the class 3 return bit (``lfa_icred_dest``). The adopt writes
the return bit together with the epoch. It is set when the answer's
``sent_edge`` is 0, that is when the destination keeps no standing credit.
A GRANT ``restart`` is ignored while the time since the adopt is below the
smaller of ``GUARD_TIME`` and the guard time that the GRANT carries in its
edge fields. When ``CTRL.enable`` falls, every
enabled destination loses ``sync`` and is marked for a restart, which is
applied like one asked for by a GRANT as soon as the destination has
drained, while the block is still disabled. A destination that waits for it
stays unsynchronised, so nothing is picked for it and no report of the old
epoch is built. The report stage builds no VOQ_STATE while the block is
disabled, so the RESTART is built, and counted in ``RESTART_SENT``, only
after ``CTRL.enable`` is set again. The queued cells are
kept, and the restart's drop flags discard the rest of each started packet.
The RESTART that follows carries a zero ``sent`` and our ``GUARD_TIME`` in
``demand`` and ``skip``.

Stages
~~~~~~

Every read is issued one cycle before its data is used. The macro returns the
contents from before any write in the read cycle, so the table wrapper
(``lfa_icred_table``) forwards the owner's write of the read cycle, and each
reader then applies, in this order of precedence, the owner's write in the use
cycle, the zero flag and the RAM data.

Enqueue stage E. ``enq_valid_i`` reads the enqueue total, and the next cycle
writes it plus one. Back-to-back enqueues of one VOQ see each other through
the wrapper's forwarding. The enqueue also adds one to ``avail`` and sets
``chk``.

Pick stage P. It runs one operation a cycle, in order: a pick from the
scheduler, a credit return from R, or a flush. P1 is the registered pick that
drives ``deq_valid_o``. It reads the pick word and the copies of the enqueue
total and the grant edge. P2 writes ``dseq + 1`` (not for a pick in drop
mode) and the dequeue total plus one, and rewrites ``avail`` and ``cred`` of
the VOQ exactly. It counts E's write of the same cycle and an enqueue of the
VOQ in the same cycle, and uses G's new edge when G writes the VOQ in the same
cycle. It sets ``vs_pend`` when the pick empties the queue. A cell after which
``dseq`` reaches the start of the last granted chunk with cells left is marked,
and the commit sets ``vs_pend`` when it hands that cell to ltx, so the report
shows the sent edge inside the last chunk.

A credit return is also a P operation. R asks for it, the scheduler holds for
one cycle and the return enters P1. In P2 it moves ``dseq`` to the next chunk
boundary, rewrites ``cred`` and pushes the VOQ_STATE (``skip`` at the old
``dseq``). It is dropped if ``dseq`` is no longer the value R saw, which only
happens when a restart zeroed it. A flush enters P1 when ibuf takes it, with
picks held while ``flush_valid_o`` is high, and sets the dequeue total to the
enqueue total.

Scheduler. A VOQ is eligible when ``avail`` and ``cred`` both exceed the
number of its picks in P1 and P2, so one VOQ is picked in every cycle while it
has three cells and three cells of credit ahead. A VOQ with a return or flush
in P1 or P2 is not eligible, because that operation is about to rewrite its
bitmaps. A VOQ in drop mode needs no credit and is picked only while its
destination has nothing between pick and commit. ``nonempty_i`` from ibuf is
also required.

Grant stage G. The GRANT register reads the grant edge and the pick-word copy
in the cycle it loads, and again in every cycle it waits. A normal grant is
decided in the next cycle, as before, writes the edge and rewrites ``cred``
from the forwarded ``dseq``. When P2 works on the same VOQ in that cycle, P2's
``cred`` write wins because it has already seen G's edge. G sets ``vs_pend``
when the new edge makes ``dseq``'s chunk the last granted one while cells are
queued. When the cell that brought ``dseq`` to that chunk is still
inside icred, a report now would show the sent edge short of the chunk, and
no later report would follow. G then sets the ``held`` bit of that cell in the
commit's queues instead, and the commit sets ``vs_pend`` when it hands the
cell to ltx, as it does for a cell that P2 marked. The bit travels with the
cell, so any number of VOQs can wait this way at once while G still makes one
decision a cycle. When the cell leaves in the cycle of the GRANT, G sets
``vs_pend`` at once. A held cell that is released instead of sent sets
nothing, because its destination is restarting. Every GRANT of the current epoch of a synchronised destination that
carries neither restart flag sets ``heard`` when its ``sent_edge`` equals the
forwarded ``dseq``, also when its edge is not newer. P2 clears ``heard`` in
every cycle in which it writes ``dseq`` of the VOQ, and the clear wins over
G's set of the same cycle.

Restart, adopt and disable touch four VOQs at once. They set the zero flags of
the pick word's ``dseq``, the grant edge and the reported demand instead of
writing four entries, and clear ``cred`` of the four VOQs in the same cycle.
An adopt writes the class-3 edge through G's own port and sets class 3's
``cred`` from it. They apply only when the destination has nothing between
pick and commit and no credit return between R and P2. A flush of one of its
VOQs may be in P1 or P2 in that cycle, for example when cells for a cleared
peer keep arriving while its last picked cells commit. The flush numbers no
cell and sends no message. It writes the dequeue total, ``avail`` and an
unchanged ``dseq``, and the change's zero flags and ``cred`` are placed after
P2's writes, so the change wins.

Report stage R. Each cycle R selects one VOQ: a RESTART request, otherwise a
VOQ with ``vs_pend`` or ``chk`` by round robin, with the sweep taking at least
every second cycle. Two cycles later, with the report word and the copies of
the enqueue total and the pick word read and forwarded, it builds the
VOQ_STATE that is due, writes the reported demand and, with an empty queue,
the idle stamp. A report is due on ``vs_pend``, when the demand moved a chunk
past the last report, and on the sweep's resync lap for an active VOQ. When
the output is busy R sets ``vs_pend`` again. A report waits while a credit
return is between R and the output, so it never overtakes the return. For an
idle VOQ inside a chunk, the sweep asks P for a credit return,
never while P1 or P2 hold that VOQ, while a numbered cell of it is still
inside icred, or while its last emptying report is pending (the stamp is
written by that report). A class 3 VOQ returns credit only when the return
bit of its destination is set. Otherwise its partly used chunk is standing
credit and stays. A separate walker steps every
cycle for RESTART repeats and the end of each guard time, which need no table.

A resync lap also finds a report due while ``heard`` of the VOQ is clear, so
an empty VOQ is reported at every lap until a GRANT confirms its sent edge.
This repeats a lost emptying report, and its repeats in turn. The sent edge
can lag ``dseq`` in an emptying report, because the last cell may wait in
icred's output queue when the report is built. The answer then echoes the
short edge, ``heard`` stays clear and the next lap carries the final edge.
A credit return writes the old ``dseq`` into ``ret_skip``. While
``ret_open`` is set, the queue is empty and the sent edge is
``round_up(ret_skip)``, a report carries ``skip`` = ``ret_skip``, so a
repeat of an unconfirmed return carries its returned range, and a repeat
without it cannot turn the returned numbers into losses at the destination.
Once a cell has been numbered, ``ret_open`` is clear and reports carry
``skip`` equal to ``sent``. A lap report of an empty VOQ whose demand was reported already
leaves the idle stamp alone, so the repeat does not put off a credit return.
When such a repeat is deferred, the lap sets ``repeat_pend``, and the report
built later from ``vs_pend`` leaves the stamp alone as well if its demand is
still the one reported.

Hazards
~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - resolution
     - check
   * - one VOQ picked in consecutive cycles while its GRANT arrives
     - P2 forwards its own write and G's edge, eligibility counts picks in P1
       and P2
     - ``a_pick_in_credit``, unit case "back-to-back dequeues meeting a GRANT"
   * - enqueue and pick of one VOQ in one cycle, one cell queued
     - P2 counts E's write and the raw enqueue, ``avail`` written once
     - ``a_avail_exact``, ``a_pick_has_cell``, unit case "enqueue and
       dequeue of one cell in one cycle"
   * - VOQ_STATE built for the VOQ that P2 numbers in the same cycle
     - R forwards P2's write of the use cycle for the demand, and takes the
       sent edge from the oldest numbered cell still inside icred
     - ``a_report_sent_edge``, unit checks that sent and demand edges come
       from one cycle and that a report counts every cell handed to ltx
       before it was built
   * - numbered cells held behind ltx by higher classes
     - they are not counted in the sent edge, so the destination's loss
       timeout does not run on them
     - ``a_send_numbered``, top-level tests ``class_interleave`` and
       ``mixed_classes``
   * - GRANT then restart, or adopt then GRANT, of one destination in
       consecutive cycles
     - the restart waits for the drain; zero flags and ``cred`` are set in
       the apply cycle, and G's write clears only its own entry's flag
     - ``a_zero_no_write``, ``a_cred_zero_edge``, unit case "GRANT then
       restart"
   * - credit return meets an enqueue and a pick of its VOQ
     - R does not ask while P1 or P2 hold the VOQ, the scheduler holds a
       cycle, the VOQ is not eligible while the return is in P1 or P2, and
       reports wait until the return is out
     - ``a_return_matches``, ``a_return_first``, unit case "credit returns
       meeting an enqueue"
   * - resync sweep meets a pick of the VOQ
     - R forwards P2's write, as for any report
     - unit case "resync laps meeting back-to-back dequeues"
   * - a GRANT confirming ``dseq`` while P2 numbers a cell of the VOQ
     - G compares with the forwarded ``dseq``, and P2's clear wins
     - unit case "confirming GRANT meeting a pick"
   * - lap repeat of a lost emptying report meets an enqueue of the VOQ
     - R forwards the enqueue stage's write, and the repeat carries the new
       demand
     - ``c_lap_repeat_meets_enq``, unit case "lost emptying reports repeated
       in the cycle of an enqueue"
   * - a GRANT makes the last chunk of two VOQs whose crossing cells are
       still inside icred
     - each cell carries its own ``held`` bit through the commit's queues
     - ``a_held_found``, unit case "two VOQs held at their last chunk"
   * - RAM contents after reset
     - reset sets every zero flag
     - unit tests start from random RAM contents
   * - flush meets a pick
     - picks held while ``flush_valid_o`` is high
     - ``a_flush_not_deq``
   * - a restart, adopt or disable in the cycle a flush of one of its VOQs is
       in P2
     - the flush writes only the dequeue total, ``avail`` and an unchanged
       ``dseq``, and the change's zero flags and ``cred`` are placed after it
     - ``a_apply_over_p2``, ``a_apply_quiet_p2`` (picks and returns), unit
       case "flush meeting the disable of its peer"
   * - a peer cleared while a cell and a VOQ_STATE to it wait in their
       registers, and set again after ``GUARD_TIME``
     - both withdrawn in the second cycle with the bit clear, queued returns
       of the peer marked stale
     - ``a_cell_peer_gone``, ``a_c3_peer_gone``, ``a_vs_peer_gone``, unit case
       "offers held at a peer disable"

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

The scheduler still decides once a cycle and P takes one operation a cycle.
Only credit returns and flushes cost a pick cycle, and a return happens at most
once per idle period of a VOQ. The class-3 path is unchanged: an enqueue sets
``avail`` at once, so the first pick and the dequeue fall in the same cycles as
before, and the number is ready in P2 before ibuf answers. A GRANT is still
decided in the cycle after it loads.

Split and flops
~~~~~~~~~~~~~~~

``lfa_icred`` holds the ports, the time base and the events, and connects
the parts below. The stages are ``lfa_icred_enq``, ``lfa_icred_pick``,
``lfa_icred_grant`` and ``lfa_icred_report``. ``lfa_icred_arb`` works out the
scheduler's eligibility and holds ``lfa_icred_sched``. ``lfa_icred_dest``
holds the per-destination state and the flush, and ``lfa_icred_commit`` the
output queues. The report side sits in ``lfa_icred_vs``, which holds the
walker ``lfa_icred_walk``, the report stage and ``lfa_icred_flags``. The
flags module keeps the per-VOQ flag bitmaps. ``lfa_icred_fifo`` and
``lfa_icred_rr`` are unchanged.

Link transmit
-------------

ltx takes data cells from icred on two paths, class 3 and classes 0 to 2,
GRANT from egrant and VOQ_STATE from icred. The dispatcher commits each of
them to one link, and each link sends its own link-local cells, then its
class 3 cells, then its lower-class cells, one cell after another. The rule
that shapes the path is that a class 3 cell never waits behind a cell of
class 0 to 2 that has not started. At a link it waits at most for the rest
of the cell in transmission, for link-local cells and for class 3 cells
committed before it. End-to-end control cells travel in class 3 and take the
class 3 path from the dispatcher on.

.. list-table::
   :header-rows: 1

   * - stage
     - class 3 data, GRANT, VOQ_STATE
     - class 0 to 2 data
   * - icred output
     - class 3 output queue, ``c3`` register and port
     - lower output queue, ``cell`` register and port
   * - dispatcher
     - taken first, on the class 3 backlog of each link
     - taken when no class 3 cell is taken, on the total backlog
   * - link queue
     - class 3 queue, one cell
     - lower queue, two cells
   * - transmit buffer
     - class 3 region, two cells of rows
     - lower region, two cells of rows
   * - read stream
     - class 3 job queue, served first at each beat
     - lower job queue

icred output
~~~~~~~~~~~~

icred already keeps class 3 and the lower classes in two output queues of
four cells. Each queue now has its own output register and port. The commit
stage still commits one head cell a cycle: the head of the class 3 queue
when it is to be dropped or the ``c3`` register is free (empty, or taken in
this cycle), and otherwise the head of the lower queue on the same condition
for the ``cell`` register. A presented cell stays until ltx takes it or the
block or the cell's peer is disabled. The cycles in which a withdrawn cell's
slot is released commit nothing, because the commit shares the release port
and the lower slot is read from the ``cell`` register.

For example, a class 0 cell sits in the ``cell`` register because neither
active link can take it. A class 3 cell picked after it reaches the ``c3``
register in the cycle after ibuf answers, and ltx takes it as soon as one
link qualifies for class 3. The class 0 cell stays presented and goes later.

A cell in an output register already counts in the sent edge of a report,
so the time it can wait there must stay far below ``LOSS_TIMEOUT``, also
while class 3 keeps every link busy. The dispatcher rule below bounds it.

Dispatcher
~~~~~~~~~~

The dispatcher takes at most one cell a cycle, class 3 before classes 0 to 2.
GRANT, VOQ_STATE and class 3 data take turns in a round robin when more than
one of them waits, so each waits for at most one cell of each of the other
two. A lower cell that a link could have taken in a cycle in which class 3
data was taken instead is marked passed. A passed lower cell goes at the
next chance, ahead of every class 3 cell, so class 3 passes the presented
lower cell at most once and it leaves icred within about one cell time of a
link.

Each link reports two backlogs in words: the class 3 backlog (the rest of
the cell in transmission and the class 3 queue) and the total backlog (that
and the lower queue). A class 3 cell may go to a usable link with credit for
its class, room in the class 3 queue, rows in the class 3 region for a data
cell, and a class 3 backlog below ``COMMIT_THRESHOLD`` (8 words). A lower
cell needs the same of the lower queue and region and a total backlog below
8 words. Among the candidates the least backlog of the same kind wins, ties
to the lower link, from an order registered one cycle earlier. A link is
held out for two cycles after a commit until its counts show the cell: for
class 3 after a class 3 commit, for the lower classes after any commit.

Link queues and the cell boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At each cell boundary a link starts, in this order, a pending link-local
cell, the head of its class 3 queue and the head of its lower queue. When
the class 3 head is a data cell whose first row has not been written yet,
the link waits for it and starts no lower cell. That wait is a few cycles,
because the read streams serve class 3 first. A lower cell committed before
the class 3 cell is thereby overtaken. Each queue starts its cells in commit
order.

A lower head is overtaken by one class 3 data cell at most. When a class 3
data cell starts while the lower queue holds a cell, the link marks its
lower head overtaken. Until that head starts (or is killed), it goes ahead
of the class 3 queue, and the link reports its total backlog as its class 3
backlog, so the dispatcher sends class 3 to another link or waits. Without
this, a class 3 stream at line rate would hold a lower cell in the queue for
as long as the stream lasts, while the sent edge of its VOQ, which counts
the cell, made the destination declare it lost after ``LOSS_TIMEOUT``. A
lower cell now waits at most for the rest of the cell in transmission and
one class 3 cell, about 68 words. Link-local cells and control cells still
go ahead of it. They are short, and control cells come at most one per
chunk of data.

For example, link 0 is sending a full class 0 cell with 6 words left, and a
second class 0 cell has just been committed behind it (total backlog 39). A
class 3 cell arrives: the class 3 backlog of link 0 is 6, so it is committed
there, its rows fill in about four cycles, and it starts when the first
class 0 cell ends. The second class 0 cell follows it.

A class 3 cell therefore waits on its link for at most 33 words of the cell
in transmission, link-local cells (2 words each) and earlier class 3 cells.
When every usable link holds an overtaken lower head, it also waits for one
of them, up to 34 more words. Before this change it could wait for a full
lower cell queued on its link and, in icred, for a lower cell that no link
could take.

Transmit buffers
~~~~~~~~~~~~~~~~

Each link builds its cells from a transmit buffer of host-beat rows that the
two ibuf read streams fill, one beat per cycle. The buffer has two regions,
class 3 in the upper half and the lower classes in the lower half, each a
ring of two cells of rows with its own head, tail, free and filled counts. A
data cell holds its rows from its commit until its last word has left. A
busy link commits its next cell while the current one still holds its rows,
so each region needs two cells.

The class 3 queue holds one cell. Class 3 is committed only while fewer than
8 words wait ahead of it, so one queued cell behind the one in transmission
keeps a link busy with class 3, and a second control cell simply goes to
another link or one cell later. A second entry would cost 122 flop bits per
link (the sealed header and the cell sizes).

.. list-table::
   :header-rows: 1

   * - build
     - rows per link
     - table depth
     - macros per link
   * - large (8 links)
     - 2 regions x 2 cells x 8 beats of 256 bits
     - 32
     - 4 x ``fakeregfile_64x64``
   * - small (4 links)
     - 2 regions x 2 cells x 16 beats of 128 bits
     - 64
     - 2 x ``fakeregfile_64x64``

The buffer sits in ``lfa_ram_1r1w``, which maps both depths onto the same
macros as the single region did, so the class 3 region costs no macro and
no flop. The wrapper reads in the cycle after the read enable and returns
the old contents for a row written in the same cycle, and the sequencer
reads row ``r`` of a cell only once the filled count of its region (which
counts a write from the next cycle) has passed ``r``.

A read stream keeps two job queues, class 3 and lower, of ``2 x NUM_LINKS``
jobs each, and issues a beat of the class 3 head whenever it has one, so a
class 3 job overtakes a lower job at a beat boundary. A read that ibuf
refuses is repeated unchanged, as the valid/ready rule asks, so class 3 takes
over after the next granted beat. Every beat carries its own link and row,
so interleaved jobs need no other state. The cells of one
link stay on one stream while any of them is being read, so each buffer has
one writer, and the rows of one region fill in commit order.

We did not pace the ibuf reads per link instead. A link needs one beat every
4 cycles, so paced reads would need only 3 or 4 rows per link, but those
would be flops (under 32 entries), the two streams would have to interleave
beats of four links each, and a read that waits behind the seg write would
leave an idle word inside a cell. Two streams carry 2 beats per cycle,
exactly the rate of 8 busy links, so there is no slack to catch up.

Parking, link-down, block disable and peer clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ltx link keeps a park state next to its link state. It follows
``park_req[l]`` and the rules of the link parking section of the interface
specification. When a link starts to drain for a park, the dispatcher stops
choosing it at once. Cells already in its queues are sent as usual, class 3
first, and ``PARK`` goes only when both queues and the cell in transmission
are empty and every class has its allocation back.

.. list-table::
   :header-rows: 1

   * - state
     - event
     - next state and action
   * - ``PS_ACTIVE``
     - ``park_req`` high and the link ``UP``
     - ``PS_DRAIN``. The link is no longer usable.
   * - ``PS_DRAIN``
     - ``park_req`` low
     - ``PS_ACTIVE``
   * - ``PS_DRAIN``
     - commit queue empty, no cell in the sequencer, no commit this cycle,
       and ``limit[c] - sent[c]`` equal to the allocation of the first
       ``LINK_CREDIT`` after the clear for every class
     - ``PS_PARK_WAIT``, ``PARK`` owed
   * - ``PS_PARK_WAIT``
     - ``PARK_ACK``
     - ``PS_PARKED``, ``park_done``
   * - ``PS_PARK_WAIT``
     - second tick of the ``LINK_INIT_TIMEOUT`` timer since ``PARK`` left
     - ``PARK`` owed again, ``park_retry``
   * - ``PS_PARKED``
     - ``park_req`` low
     - ``PS_UNPARK_WAIT``, ``UNPARK`` owed
   * - ``PS_UNPARK_WAIT``
     - ``UNPARK_ACK``
     - ``PS_ACTIVE``, or ``PS_DRAIN`` when ``park_req`` is high again,
       ``unpark_done``, ``LINK_CREDIT`` owed
   * - ``PS_UNPARK_WAIT``
     - second timer tick since ``UNPARK`` left
     - ``UNPARK`` owed again, ``park_retry``
   * - any
     - ``link_up`` low, or the link cleared by initialisation
     - ``PS_ACTIVE``

An owed park cell goes at the next cell boundary after a pending
``LINK_INIT_ACK`` or ``LINK_INIT`` and ahead of ``LINK_CREDIT``,
``LINK_SYNC`` and data. In ``PS_PARK_WAIT``, ``PS_PARKED`` and
``PS_UNPARK_WAIT`` the link sends no ``LINK_CREDIT`` or ``LINK_SYNC``.
``link_parked[l]`` is high in ``PS_PARKED`` once the sequencer and the
output queue are empty, because a repeated ``PARK`` can still be leaving
when the first ``PARK_ACK`` comes. The commit from the dispatcher lags its
choice by a cycle, so a cell chosen in the last ``PS_ACTIVE`` cycle still
joins the queue and leaves ahead of ``PARK``.

When ``link_up`` falls, or a ``LINK_INIT`` clears the link, every cell in
both queues is killed. A killed cell is not sent, and its rows are freed
once its read stream has written them, class 3 queue first, so every slot
read finishes and ibuf frees the slot. The destination recovers the cell as
it would a cell lost in the fabric. A cell in transmission is abandoned when
``link_up`` falls and finished on a clear.

While ``CTRL.enable`` is clear, every cell in both queues is killed in the
same way, and so is every queued cell whose peer has its bit clear in
``PEER_MASK``. Each queue entry looks up its peer in the mask every cycle
(a 64-to-1 multiplexer in the large build) into a register, so the kill
shows one cycle after the register changes and the mask stays off the
start decision. A cell in the commit register is looked up in the cycle of
its commit. Killed cells are drained whether or not the PCS takes words. A
cell killed this way gives back the link credit it took at commit, and a
data cell counts in ``TX_RESTART_DROP``.

A cell taken from a queue stays pending until its first word has been on
offer on ``link_tx_valid_o``. While the PCS holds ready low, two cells can
be pending on a link: the cell in transmission and one complete control
cell before it, both behind the word on offer in the output queue. Each
pending cell has a slot with its peer, class and cost, and its words carry
the slot number. A pending cell of a disabled peer is purged: the sequencer
stops it, its words in the output queue turn dead and are skipped at the
head without being offered, its rows are freed, and its cost comes off both
the sent count and the started count that ``LINK_SYNC`` reports. A cell
whose first word has been on offer is finished, because a word on offer
stays until it moves. So a cell still leaves after the disable only if its
first word was first offered within two cycles after the access cycle of
the write, and that is at most one cell per link.

For example, link 2 has the last word of a class 0 cell on offer while the
PCS holds ready low. Behind it in the output queue wait both words of a
VOQ_STATE for peer 5, and a class 3 data cell for peer 5 sits in the class 3
queue. Software clears peer 5. One cycle later the queue entry is killed and
the VOQ_STATE is purged. The data cell is drained once its rows are
written, without waiting for ready. When ready returns, the class 0 cell
ends and the dead words of the VOQ_STATE are skipped.

Clock gates
~~~~~~~~~~~

Each ltx link and each lrx link has one ``lfa_clk_gate``. The table lists
what runs on which clock.

.. list-table::
   :header-rows: 1

   * - unit
     - free clock
     - gated clock
   * - ltx link
     - link state, fill count, LINK_INIT numbers, pending ``LINK_INIT``,
       ``LINK_INIT_ACK``, ``LINK_CREDIT`` and ``LINK_SYNC`` requests, clear
       hold-off, park state, owed park cell, retry timer
     - credit counts and limits, the allocation seen, advertised limit,
       class 3 and lower queues, queued words and row counts, word
       sequencer, pending cells, transmit buffer, CRC, output queue
   * - lrx link
     - wake counter
     - framing, hunt and CRC check, receive buffer, main and class 3
       descriptor queues, credit accounting and advertised limit

The ltx gate is closed only while the link is parked now and in the next
cycle, link-up is high, and the sequencer and output queue are empty. The
enable looks at the next park state, so the gated logic sees the cycle in
which a clear or an unpark request takes the link out of ``PS_PARKED``, and
an owed ``UNPARK`` leaves at once. The lrx gate is closed while the link is
parked and up, no cell of the link is buffered or being read, no credit
update is pending, and no word has arrived for four cycles. It opens in the
cycle a word arrives, ``link_up`` falls or the link is cleared, so a
``LINK_INIT`` from a far end that restarted is framed and answered. The
shared link timers, the dispatcher and the read streams are not gated.
Assertions (``a_gate_open_when_busy`` in ltx, ``a_gate_open_on_word`` in
lrx) check that no clear, commit, buffer write, credit message, cell start or
received word meets a closed gate.

The testbench ``tb_lfa_link`` (``make test-unit``) runs ltx and lrx against
a far-end model of every link written from the interface specification. It
parks a link while class-3 cells are queued on it and checks that every
offered cell arrives once, in order per link, with its payload and CRC. It
also covers a lost ``PARK``, a lost and a duplicated ``PARK_ACK``, a lost
``UNPARK_ACK``, a change of mind after ``PARK`` and during the drain, a
park request that returns while ``UNPARK`` waits for its answer, an
unpark that must reach the far end within 40 cycles, a ``LINK_INIT`` from
the far end on a parked link (its first ``LINK_CREDIT`` must carry exactly
the allocation), and link-up loss while draining, waiting and parked. In
the phases ``disable with ready low`` and ``peer cleared with ready low``
the PCS model holds ready low on every link while the block is disabled or
one of two peers is cleared. Afterwards only a cell that had started may
leave, one per link. Every other cell taken for that peer must be counted
as dropped, the cell events must match the first words that moved, and once
the links are idle the granules counted as sent must equal those the far
ends received. In the phase ``class 3 behind class 0`` the far ends send
256-byte class 0 cells whenever their credit allows and a short class 3 cell
now and then, and each class 3 cell must reach a write stream within 12
cycles of its last link word.

Order per VOQ
~~~~~~~~~~~~~

Class 3 VOQs are VOQs of their own, so overtaking moves cells of one class
past cells of other VOQs only. The cells of one VOQ keep their pick order up
to the link: one output queue and one register in icred, one dispatcher
input and one queue per link, each in order. Across links order is not kept
in any case, and rob puts the cells back in sequence order. A VOQ_STATE of a
lower-class VOQ can overtake data cells that its sent edge counts and that
still wait in the ``cell`` register or a lower queue. The two bounds above
let such a cell leave within a few cell times of a link (about 100 words
in all), far below ``LOSS_TIMEOUT``, unless the switch element withholds
the link credit of its class.

Submodules
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lfa_ltx``
     - shared link timers, buffer write routing, wiring
   * - ``lfa_ltx_dispatch``
     - link choice, commit register, stream choice, ``class_ok``
   * - ``lfa_ltx_stream``
     - the two job queues of one read stream, beat reads, buffer writes
   * - ``lfa_ltx_link``
     - cell boundary choice, word sequencer, cell in transmission, pending
       cells
   * - ``lfa_ltx_link_state``
     - link state, ``LINK_INIT`` numbers, link-local cell requests, credit
       counters
   * - ``lfa_ltx_park``
     - park handshake, clock gate of the parked link
   * - ``lfa_ltx_queue``
     - class 3 and lower queues, backlogs, row counts of both regions
   * - ``lfa_ltx_frame``
     - transmit buffer, word assembly, CRC, output queue and its pending
       and dead words, cell events
