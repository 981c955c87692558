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
       increasing chunk number, and rob relies on that order: it enters the
       chunk in its chunk table and finds a context's chunks there by number.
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
