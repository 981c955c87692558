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
     - last reported demand (16), idle stamp (13 large, 11 small)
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
   * - zero flags
     - the entry reads as zero: enqueue total, pick word, ``dseq`` alone,
       grant edge, reported demand
     - reset and destination-wide changes set them, the owner's write clears
       its own

Per destination we keep the peer enable, ``sync``, the epoch, the restart
request, the guard time and its stamp, and a count of cells between pick and
commit (``lfa_icred_dest``).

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
queued.

Restart, adopt and disable touch four VOQs at once. They set the zero flags of
the pick word's ``dseq``, the grant edge and the reported demand instead of
writing four entries, and clear ``cred`` of the four VOQs in the same cycle.
An adopt writes the class-3 edge through G's own port and sets class 3's
``cred`` from it. They apply only when the destination has nothing between
pick and commit, nothing in P1 or P2, and no credit return in flight.

Report stage R. Each cycle R selects one VOQ: a RESTART request, otherwise a
VOQ with ``vs_pend`` or ``chk`` by round robin, with the sweep taking at least
every second cycle. Two cycles later, with the report word and the copies of
the enqueue total and the pick word read and forwarded, it builds the
VOQ_STATE that is due, writes the reported demand and, with an empty queue,
the idle stamp. A report is due on ``vs_pend``, when the demand moved a chunk
past the last report, and on the sweep's resync lap for an active VOQ. When
the output is busy R sets ``vs_pend`` again. A report waits while a credit
return is between R and the output, so it never overtakes the return. For an
idle class 0 to 2 VOQ inside a chunk, the sweep asks P for a credit return,
never while P1 or P2 hold that VOQ, while a numbered cell of it is still
inside icred, or while its last emptying report is pending (the stamp is
written by that report). A separate walker steps every
cycle for RESTART repeats and the end of each guard time, which need no table.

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
   * - RAM contents after reset
     - reset sets every zero flag
     - unit tests start from random RAM contents
   * - flush meets a pick
     - picks held while ``flush_valid_o`` is high
     - ``a_flush_not_deq``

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

``lfa_icred`` holds the ports, the scheduler's eligibility and the per-VOQ
flags. The stages are ``lfa_icred_enq``, ``lfa_icred_pick``,
``lfa_icred_grant`` and ``lfa_icred_report`` with the walker
``lfa_icred_walk``. ``lfa_icred_dest`` holds the per-destination state and
the flush, ``lfa_icred_commit`` the output queues, and ``lfa_icred_sched``,
``lfa_icred_fifo`` and ``lfa_icred_rr`` are unchanged.
