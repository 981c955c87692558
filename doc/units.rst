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
