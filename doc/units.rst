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

Link transmit buffers, parking and clock gates
----------------------------------------------

Each ltx link builds its cells from a transmit buffer of host-beat rows that
the two ibuf read streams fill, one beat per cycle. A data cell holds its rows
from its commit until its last word has left, and the next cell is committed
once fewer than 8 words wait ahead of it. The next cell's beats therefore
land while the current cell still holds its own rows, so a busy link needs
two cells of rows.

.. list-table::
   :header-rows: 1

   * - build
     - rows used per link
     - table depth
     - macros per link
     - bits per link
   * - large (8 links)
     - 2 cells x 8 beats of 256 bits
     - 32
     - 4 x ``fakeregfile_64x64``
     - 4,096
   * - small (4 links)
     - 2 cells x 16 beats of 128 bits
     - 32
     - 2 x ``fakeregfile_64x64``
     - 4,096

The buffer sits in ``lfa_ram_1r1w`` with at least 32 rows, the smallest depth
that the wrapper maps onto register-file macros, so it holds no flops. The
large build addresses rows 0 to 15 only. Before this, the large build held
the 32,768 bits of its eight buffers in flops. The wrapper reads in the cycle
after the read enable and returns the old contents for a row written in the
same cycle, as the flop array did, and the sequencer reads row ``r`` of a
cell only once the filled count (which counts a write from the next cycle)
has passed ``r``. The word timing is thus unchanged, including the zero-load
class-3 path.

We did not pace the ibuf reads per link instead. A link needs one beat every
4 cycles, so paced reads would need only 3 or 4 rows per link, but those
would still be flops (under 32 entries), the two streams would have to
interleave beats of four links each, and a read that waits behind the seg
write would leave an idle word inside a cell. Two streams carry 2 beats per
cycle, exactly the rate of 8 busy links, so there is no slack to catch up.

Park handshake
~~~~~~~~~~~~~~

Each ltx link keeps a park state next to its link state. It follows
``park_req[l]`` and the rules of the link parking section of the interface
specification.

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
     - link state, LINK_INIT numbers, pending ``LINK_INIT``,
       ``LINK_INIT_ACK``, ``LINK_CREDIT`` and ``LINK_SYNC`` requests, clear
       hold-off, park state, owed park cell, retry timer
     - credit counts and limits, the allocation seen, advertised limit,
       commit queue, backlog and row counts, word sequencer, transmit
       buffer, CRC, output queue
   * - lrx link
     - wake counter
     - framing, hunt and CRC check, receive buffer, descriptor queue, credit
       accounting and advertised limit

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
the allocation), and link-up loss while draining, waiting and parked.
