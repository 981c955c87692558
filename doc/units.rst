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
   * - ``class_occ[c]``
     - registered count of slots held by class ``c``: taken and not yet freed.
       A take is visible the cycle after it; a free may be seen later.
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
     - icred drops a dequeued cell (restart) and returns its slot.
   * - ``flush_valid``, ``flush_voq``, ``flush_ready``
     - splice the whole VOQ onto the free list in one operation and reduce
       the class occupancy by its cell count. icred issues it when a peer is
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
       scheduler; ltx still applies ``cell_ready``.
   * - ``cell_valid``, ``cell_ready``, ``cell`` (``tx_cell_t``)
     - one data cell to send, with its destination, class, epoch and sequence
       number already assigned. ltx owns the slot from the transfer on.
   * - ``vs_valid``, ``vs_ready``, ``vs`` (``vs_msg_t``)
     - one VOQ_STATE to send to ``vs.peer``.
   * - ``grant_valid``, ``grant_ready``, ``grant`` (egrant to ltx)
     - one GRANT to send to ``grant.peer``.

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
``rxs_ready`` low on any beat. The two streams carry unrelated cells, and the
cells of one link always use the same stream.

End-to-end control cells leave lrx one at a time: GRANT to icred and
VOQ_STATE to egrant, each on a valid/ready pair with ``peer`` set to the
sending node. lrx drops cells whose destination is not this node's
``node_id``.

Egress grant and reorder buffer
-------------------------------

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``alloc_valid``, ``alloc`` (``chunk_alloc_t``)
     - egrant has granted chunk ``chunk_no`` of context ``ctx`` and placed it
       in physical chunk ``pchunk``. Chunks of one context are allocated in
       increasing chunk number; rob appends it to the context's chunk list.
   * - ``free_valid``, ``free`` (``chunk_free_t``)
     - rob has released every slot of the physical chunk. ``used_bytes`` is
       the payload that really arrived in it, for the pacer refund. At most
       one per cycle, always accepted.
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
     - the source whose packet holds egress class ``c``.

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
   * - ``cell_wait``
     - a data cell in credit waits for link capacity (icred offers a cell
       and ltx does not take it).
   * - ``evt`` (``ltx_evt_t``)
     - per-link pulses: park finished, unpark finished, park cell sent again.

Registers and events
--------------------

``lfa_pwr_csr`` drives ``cfg`` (``cfg_t``) from its registers; every field is
static for the units unless the interface specification says a change takes
effect at once. Each unit reports one-cycle event pulses in its ``*_evt_t``
struct; a vector field (one bit per link) may have several bits set in one
cycle.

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
``dt = et`` into both copies, lowers the class occupancy by the count and
pushes ``(head, count)`` onto the chain FIFO when the count is not zero. D2
writes ``HR`` with ``use_first`` set. The cells are counted in the class
occupancy until the chain is pushed and on the flush path afterwards, so the
slot conservation check holds in every cycle.

An enqueue of the flushed VOQ in an earlier cycle is flushed, and one in a
later cycle is kept. The walker feeds the chain to the free list one slot a
cycle and reads the link RAM only in cycles where D1 holds no dequeue, which
it knows from a D1 register.

``flush_ready`` is low while ``deq_valid`` is high, while the chain FIFO
(four entries) would be full with the flush in D1 counted, and while an
enqueue of the same VOQ is offered. Note that ``flush_ready`` depends on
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
2,200 flop bits: 1,024 in the four bitmaps, about 170 in the two pipelines and their forwarding registers, 110
in the chain FIFO and walker, about 330 in the free list staging and
prefetch, 540 in the read data path and 44 in the class occupancy.
