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
  commit (``G + 1``, ``H + 1``) or a chunk free (``H - 1``). It also keeps the
  ``grant_known`` bitmap and the per-node ``held3`` counts, and hands the old
  ``H`` to the class totals in ``lfa_egrant``.
* The VOQ_STATE stage (``lfa_egrant_vs``, the second stage of the VOQ_STATE
  pipeline) writes the record ``{sent, D}`` of one context when it takes a
  report of the current epoch.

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
VOQ_STATE of the new epoch raises its demand (class 3 is placed its standing
chunks by the restart itself). The known bits also make an initialisation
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

A chunk free from rob needs the same record port. rob raises at most one free
per cycle and egrant takes it always, so the free has priority: in a cycle in
which ``free_valid`` is high no pick is made and the read is issued for the
freed context instead. The registered free then reaches the account stage
alone. Every free follows a grant of its chunk, so grants can still be made in
at least every other cycle. That is more than the pacer allows and more than
the egress drains (one cell per cycle, so at most one chunk per four cycles).
The free chunk list and the pacer take the free in the cycle after it
arrives, as before.

Standing credit and class totals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The standing rule needs ``H < STANDING`` for the class 3 context of every node
in one cycle. Each node keeps ``held3`` in flops, the class 3 ``H`` saturated
at 7 (3 bits). The account stage writes it with every change of a class 3
``H``, and a clear zeroes it. ``STANDING`` is at most 7, so ``held3 <
STANDING`` equals ``H < STANDING`` for any value of the register, also right
after software changes it.

``class_held[c]`` and the class 3 extra count are updated in the account
cycle from the old ``H`` of the record, as before. Because a free
and a commit never share the stage, the old rule for a free and a commit of
one context in one cycle is gone.

Owner cache
~~~~~~~~~~~

The pool of the contexts that do not own the egress of class ``c`` is
``CLASS_POOL[c] - OWNER_RESERVE`` minus the chunks of the class not held by
the owner, so it needs the owner's ``H``. Each class keeps it in a register
while its owner holds the egress. When ``owner_node[c]`` or
``owner_valid[c]`` changes, the entry is marked stale and a fetch reads
``u_owner_held_ram`` (one fetch per cycle, lowest class first). While the
entry is fresh, every account write of the owner's context updates it. While
it is stale, the pool flags count the owner's chunks as other chunks, which
only holds the other contexts back for the two or three cycles of the fetch.
A fetch whose owner changed again before it returns is dropped and issued
again.

GRANT queue
~~~~~~~~~~~

The queue selects the next pending context as before and issues the read of
``u_queue_edge_ram``. The message is built in the next cycle from the data and
goes to the output register, or into a one-entry skid register when ltx holds
the output. A new select is made only when the skid register will be empty
in the next cycle, so one GRANT per cycle still leaves when ltx takes one
per cycle.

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
     - input registers, pick, source cap, class pool flags, hungry and
       known bitmaps, wiring
   * - ``lfa_egrant_vs``
     - VOQ_STATE stages, ``u_vs_ram``, ``u_vs_edge_ram``, rob edge output
   * - ``lfa_egrant_account``
     - account stage, ``u_record_ram``, ``u_demand_ram``, class totals,
       ``held3``, ``grant_known``, alloc output
   * - ``lfa_egrant_owner``
     - owner cache and fetch, ``u_owner_held_ram``
   * - ``lfa_egrant_queue``
     - GRANT queue, ``u_queue_edge_ram``, skid register
   * - ``lfa_egrant_pool``
     - free chunk list, ``u_list_ram``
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

The unit testbench runs five directed phases after its random ones. Each is
checked by the testbench's reference model (grant reasons, pools, chunk
numbers, edges to rob, GRANT edges never going back and never beyond the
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
