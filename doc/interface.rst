Interface specification
=======================

Lydd-FA connects a host that speaks AXI4-Stream to a fabric of switch
elements. Packets from the host are cut into cells of up to 256 bytes, queued
per destination and class, and sent on the fabric links only against credit
that the destination has granted. Cells from up to 64 peers are put back in
order per source and class and handed to the host as whole packets. This page
specifies what is seen at the ports and in the registers, closely enough that
a reference model and its tests can be written without the RTL. Where the
page is silent, the testbench must accept any behaviour.

The class model follows the reference document *Virtual SpaceWire Networks:
A Mechanism for Real-Time Applications*, sections "Virtual Networks" and
"Mixed speed networks and the babbling idiot node": class 3 has the whole
bandwidth reserved, lower classes get what the higher classes leave, every
class has its own buffer and credit on every link, and a babbling source is
held back by the credit it receives.

Builds
------

Both builds come from one source. ``+define+LFA_SMALL`` selects the small one.

.. list-table::
   :header-rows: 1

   * - parameter (``lfa_pkg``)
     - large
     - small
   * - ``NUM_LINKS``, fabric links
     - 8
     - 4
   * - ``BEAT_BYTES``, host beat
     - 32 (256 bits)
     - 16 (128 bits)
   * - ``NUM_NODES``, nodes
     - 64
     - 16
   * - ``NODE_W``, node id width
     - 6
     - 4
   * - ``IBUF_SLOTS``, ingress cell slots (256 B each)
     - 1,024
     - 256
   * - ``ROB_CHUNKS``, egress chunks (1 KB, 4 slots each)
     - 128
     - 32
   * - ``BUILD_CODE``
     - 0
     - 1

Clock and reset
---------------

The block has one clock, ``clk_i`` (333 MHz), and one asynchronous
active-low reset, ``rst_ni``. There is no other clock domain, so a reset of
the block is a reset of everything in it. The reset is synchronised inside:
it asserts at once and releases two clock edges after ``rst_ni`` rises, so
the block is still in reset for the two cycles after ``rst_ni`` rises. The
first transfer on any port can happen on the third rising edge after
``rst_ni`` rises.

No port accepts a transfer while the logic behind it is in reset:

* ``s_axis_tready_o`` is low. After reset it stays low until ``CTRL.enable``
  is set.
* ``pready_o`` is low, so an APB access that has started waits. It completes
  in the first cycle after the reset ends and sees reset values.
* ``link_rx_ready_o`` is low. It may stay low for up to 512 further cycles
  while state held in RAM is initialised, and is then high in every cycle.
* ``m_axis_tvalid_o`` and ``link_tx_valid_o`` are low.

A reset of this adapter alone, with its peers and the switch elements
running, looks like this from outside: every link goes through link
initialisation (see `Link initialisation`_), and every enabled peer goes
through the restart protocol (see `Restart`_) in both directions. Because
of the restart hold-off, data flows again no earlier than ``2 x GUARD_TIME``
cycles after the reset (16,384 cycles at reset values), so tests usually
program a shorter guard time. Packets
that were partly sent or partly delivered at the reset are lost at this
adapter. At a peer they end cut short or are dropped, and are counted there.

Host ingress
------------

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - 1
     - beat handshake
   * - ``s_axis_tdata_i``
     - ``BEAT_BYTES`` x 8
     - packet bytes, byte 0 in bits 7:0
   * - ``s_axis_tkeep_i``
     - ``BEAT_BYTES``
     - valid bytes of the beat
   * - ``s_axis_tlast_i``
     - 1
     - last beat of a packet
   * - ``s_axis_tid_i``
     - 2
     - class of the packet (the stream it belongs to)
   * - ``s_axis_tdest_i``
     - ``NODE_W``
     - destination node
   * - ``s_axis_tuser_i``
     - 2
     - class, equal to ``tid``

``s_axis_tready_o`` is high when the block is out of reset and
``CTRL.enable`` is 1, except for the short waits for a free slot given in
`Admission`_. It never falls because a lower class holds buffer space that
class 3 is reserved, provided the reserves are programmed as `Software
rules`_ require.
Clearing ``CTRL.enable`` takes ``tready`` low from the next cycle, and a
packet that was open stays open and continues when the block is enabled again.

Each class is its own AXI4-Stream stream, identified by ``tid``. Beats of
different classes may interleave at any beat. Within a class, packets are
contiguous, so the beats of a class form whole packets one after another.
A packet is 1 byte to 64 KB (65,536 bytes). On every beat but the last,
``tkeep`` must be all ones. On the last beat it must be contiguous from byte
0 and not zero.

Malformed packets
~~~~~~~~~~~~~~~~~

A beat that breaks a rule is malformed. The outcome depends on whether the
beat is the first of its packet.

* A malformed first beat drops the whole packet. No cell is sent, and the
  rest of the packet (beats of the same ``tid`` up to ``tlast``) is accepted
  and discarded.
* A malformed later beat ends the packet. The cells already formed are sent,
  and the last of them carries ``last`` and ``aborted``. The malformed beat and
  the rest of the packet up to ``tlast`` are accepted and discarded. The
  aborted cell always carries at least one byte, because the adapter holds a
  full cell back until the next beat of its packet arrives.

The cause is counted once per packet, in the first matching row of this
table. Discarded beats are never counted.

.. list-table::
   :header-rows: 1

   * - cause
     - rule broken
     - counter
   * - field change
     - ``tuser`` differs from ``tid``, or ``tdest`` differs from the
       packet's first beat
     - ``FIELD_CHANGE``
   * - bad keep
     - ``tkeep`` zero, or not contiguous from byte 0
     - ``BAD_KEEP``
   * - short beat
     - ``tkeep`` not all ones on a beat without ``tlast``
     - ``SHORT_BEAT``
   * - too long
     - the beat takes the packet past 65,536 bytes
     - ``TOO_LONG``
   * - bad destination (first beat only)
     - ``PEER_MASK`` bit of ``tdest`` is 0
     - ``BAD_DEST``

Admission
~~~~~~~~~

The ingress buffer is shared. Each class ``c`` has a reserve of slots that
only it may use, and takes slots beyond its reserve from the shared remainder.
A slot is taken in the cycle in which the first beat of its cell is accepted.
It is given back when the cell has been read out for a link or dropped at the
source, or, for a cell of a flushed VOQ (see `Restart`_ and ``PEER_MASK``),
when it is put back on the free list, at most one slot per cycle after the
flush.

The reserve in force, ``res[c]``, follows the register ``RESERVE[c]``. It
takes a lower value from the cycle after the write. It climbs to a higher
value one slot at a time: in a cycle in which the free-slot check below
passes and no shared take happens, the lowest class whose ``res`` is below
its ``RESERVE`` gains one slot, and the climb counts as a shared take of that
cycle. A raised reserve is therefore only ever made of free shared slots and
never takes one that another reserve needs. At reset ``res`` equals the
reset value of ``RESERVE``.

These quantities decide admission. ``t`` is the cycle of the decision, and a
value "of cycle ``t``" is the value at the start of that cycle, so it
includes every take, return and climb of the cycles before.

.. list-table::
   :header-rows: 1

   * - name
     - value
   * - ``occ[c]``
     - slots held by class ``c``
   * - ``use[c]``
     - shared slots held by class ``c``: ``max(0, occ[c] - res[c])``
   * - ``F``
     - free shared slots:
       ``max(0, IBUF_SLOTS - sum over c of max(occ[c], res[c]))``
   * - ``scale(k, x)``
     - ``floor(x * 2^k / 16)``, a factor of 1/16 (``k`` = 0) to 2048
       (``k`` = 15). ``k`` = 4 is a factor of 1.
   * - ``H``
     - headroom of a packet past its class limit: ``IBUF_SLOTS / 16``, 64
       [16] slots
   * - ``count[v]``
     - cells queued in VOQ ``v``: handed to its queue and not yet dequeued.
       A cell is handed to its queue 3 or more cycles after its last beat,
       and a full cell without ``tlast`` only once the next beat of its
       packet has arrived.

Admission is decided once per packet, at its first beat, in the cycle the
beat is accepted. A well-formed first beat of class ``c`` to VOQ ``v`` in
cycle ``t`` is admitted when

* ``occ[c]`` of cycle ``t`` is below ``res[c]`` of cycle ``t`` (the reserve
  has room), or
* all three of these hold:

  * the class is within its dynamic limit: ``use[c]`` of cycle ``t-2`` is
    below ``scale(ADMIT_SHIFT[c].CLASS, F)``, with ``F`` computed from the
    values of cycle ``t-2``,
  * the VOQ is not over its limit: its bit ``over[v]`` (below) is clear in
    cycle ``t``,
  * a shared slot is free: ``F`` of cycle ``t-2`` is greater than the number
    of shared takes in cycles ``t-2`` and ``t-1``. A take of class ``c`` in
    cycle ``s`` is shared when ``occ[c]`` of cycle ``s`` is not below
    ``res[c]`` of cycle ``s``.

Otherwise the whole packet is discarded to ``tlast`` and ``ADMIT_DROP``
counts it. An admitted packet counts once in ``PKT_IN[c]``.

Every later cell of an admitted packet, taking its slot in cycle ``t``, needs
the reserve to have room, or both a free shared slot (as above) and
``use[c]`` of cycle ``t-2`` below ``scale(ADMIT_SHIFT[c].CLASS, F) + H``.
Otherwise the packet is ended like a malformed later beat: the held cell goes
with ``last`` and ``aborted``, the rest is discarded, and ``CEILING_ABORT``
counts it. Every cell handed to its queue counts once in ``CELL_IN[c]``.

The VOQ limit is kept as one bit per VOQ, ``over[v]``. The bit is evaluated
in every cycle ``s`` in which the VOQ gets a cell, loses one to a dequeue, or
is visited by the sweep. It is then set when ``count[v]`` after that cycle's
operations is at least 1 and at least ``scale(ADMIT_SHIFT[c].VOQ, F)``, where
``c`` is the VOQ's class and ``F`` is computed from the values of cycle
``s-2``, and cleared otherwise. A flush clears it. The new bit is seen by
decisions from cycle ``s+1``. The sweep visits one VOQ in every cycle in
which some VOQ holds a cell and no dequeue or flush starts, in the order 0,
1, ... ``NUM_VOQ``-1 and round again, so a VOQ that moves no cell is
evaluated at least once in every ``NUM_VOQ`` such cycles.

Because the checks read values two cycles old, the class limit can let up to
two more packets in than an exact rule would. The VOQ limit also lets in the
packets whose cells are not yet queued, three or more when one-beat packets
arrive back to back. The reserve and free-slot checks never lend out a slot
that another class's reserve needs. The free-slot check counts every take
and climb exactly and sees a slot given back only from the third cycle after,
so it errs only towards refusal.

For example, in the large build at reset values, class 0 alone sending to one
destination that grants nothing fills its reserve of 32 slots, and then
grows in the shared remainder of 864 slots. Its VOQ stops at ``count`` = 598,
where ``F`` = 1024 - (598 + 32 + 32 + 64) = 298 and the VOQ limit ``2F`` is
596. The class itself would stop near ``use`` = 692, where ``F`` = 172 and the
factor is 4, so a packet to another destination of class 0 is still
admitted, and it can grow by about 138 cells before it meets the class
ceiling. Each cell of a packet raises ``use`` by one and lowers ``F`` by one,
so a packet admitted just below the class limit can grow by about 13 cells
past it before ``use`` reaches ``4F + 64`` and it is ended. When the three
lower classes hold equal shares, a packet is ended only once ``F`` has
fallen to about 52.

Higher factors admit more but end more packets part way, because the class
ceiling then falls faster as a packet grows. In the small build with factors
of 4 for a VOQ and 8 for a class, a hot VOQ filled with 16-cell packets stops
at 192 cells with 32 shared slots free, and a 16-cell packet of the same
class to another destination meets the class ceiling after about 10 cells.

A testbench can check every decision exactly while no slot is given back,
no reserve climbs and no VOQ is dequeued or flushed, for instance while the
destinations grant nothing and the reserves have not been raised. Then
``occ``, ``F`` and the shared takes follow from the accepted beats alone.
``over[v]`` can only rise then. Count the cells of ``v`` whose last beat has
been accepted (a full cell without ``tlast`` from the next beat of its
packet). From the first cycle in which that number is at least the VOQ limit
of that cycle, either outcome of the VOQ check must be accepted for
``NUM_VOQ + 16`` cycles, and after that the check refuses. Before that cycle
the VOQ check passes.

``s_axis_tready_o`` does not depend on admission. It is low outside
``CTRL.enable``, and while no free slot is offered, which happens only while
no slot has been free for more than four cycles. Because no class takes
another class's reserve, class 3 is admitted whenever it holds fewer than
``res[3]`` slots, whatever classes 0 to 2 hold, and ``tready`` is then low at
most until four cycles after the last of its own slots was given back.

Host egress
-----------

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - 1
     - beat handshake
   * - ``m_axis_tdata_o``
     - ``BEAT_BYTES`` x 8
     - packet bytes, byte 0 in bits 7:0, bytes past ``tkeep`` zero
   * - ``m_axis_tkeep_o``
     - ``BEAT_BYTES``
     - contiguous from byte 0; zero only on a null beat
   * - ``m_axis_tlast_o``
     - 1
     - last beat of a packet
   * - ``m_axis_tid_o``
     - 2 + ``NODE_W``
     - ``{class, source node}``
   * - ``m_axis_tdest_o``
     - ``NODE_W``
     - own node id (``NODE_ID``)
   * - ``m_axis_tuser_o``
     - 3
     - ``{cut_short, class}``: bit 2 cut_short, bits 1:0 class

Every payload byte of a packet leaves in order and packed, ``BEAT_BYTES`` per
beat, with a partial beat only at the end. A cell carries 256 bytes (the last
cell of a packet may carry fewer), so cell boundaries fall on beat
boundaries: every 8 beats in the large build and every 16 in the small one.

Ordering rules:

* Per source, destination and class, packets are delivered in the order the
  source host sent them, with none duplicated.
* Packets of one class never interleave. Once the first beat of a packet has
  left, the class belongs to that packet until its ``tlast``.
* At a cell boundary of an open packet, a packet of another class may be
  inserted, and it has another ``tid``. Class 3 goes first. Classes 0 to 2
  share the port by weighted round robin with ``EGRESS_WEIGHT`` cells per
  turn.
* A class 3 cell waits at egress for at most 11 beats of class 0 to 2
  cells in the large build and 19 in the small one, which are the rest of
  the lower cell that egress has started to read and the four beats of its
  output FIFO. The wait is
  counted from the cycle in which the cell would leave on an idle egress
  port, given the cycle in which it and every cell before it in its flow
  had arrived at the link receive ports. After that wait the class 3 cell
  leaves ahead of every other lower cell, also of one that arrived earlier.
  With short lower cells the beats may belong to up to five cells.
* Delivery is cut-through: a cell can leave as soon as it and every cell
  before it in its flow have arrived. The packet's later cells may still be
  on the fabric.

A packet that is not delivered whole is marked, never silently shortened.

.. list-table::
   :header-rows: 1

   * - case
     - egress beats
   * - packet with an aborted cell (from a malformed or ceiling beat at the
       source)
     - the payload of every cell, then ``tlast`` and ``cut_short`` on the last
       data beat of the aborted cell
   * - packet cut short at egress (a lost cell, the owner idle timeout or a
       restart flush) after its first beat left
     - the beats of every cell released so far, then one null beat: ``tkeep``
       zero, ``tdata`` zero, ``tlast`` and ``cut_short`` set
   * - packet whose first cell was lost or flushed before release
     - nothing

``m_axis_tdest_o`` holds ``NODE_ID`` on every beat. ``CUT_SHORT`` counts
every packet that ends with ``cut_short``. ``PKT_DELIVERED[c]`` counts every
``tlast`` beat of class ``c`` and ``CELL_DELIVERED[c]`` every cell released.

Fabric links
------------

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``link_up_i[l]``
     - ``NUM_LINKS``
     - the PCS gasket has a working link
   * - ``link_tx_valid_o[l]``, ``link_tx_ready_i[l]``
     - ``NUM_LINKS``
     - transmit word handshake
   * - ``link_tx_data_o[l]``
     - ``NUM_LINKS`` x 64
     - transmit word
   * - ``link_rx_valid_i[l]``, ``link_rx_ready_o[l]``
     - ``NUM_LINKS``
     - receive word handshake
   * - ``link_rx_data_i[l]``
     - ``NUM_LINKS`` x 64
     - receive word

A word moves in a cycle where valid and ready are both high, and valid never
waits for ready. A word on offer stays on offer, unchanged, until it moves,
unless ``link_up_i[l]`` falls. The words of a cell go in order and may be
separated by idle cycles. From the first clock edge at which ``link_up_i[l]`` is low,
``link_tx_valid_o[l]`` is low, so it can still be high in the cycle in which
``link_up_i[l]`` falls. While ``link_up_i[l]`` is low the adapter ignores the
receive side of the link and abandons any cell in progress in either
direction. Out of reset and initialisation, ``link_rx_ready_o`` is
always high. The receiver never back-pressures a link, and link credit keeps
its buffer from overrunning.

Cell format
~~~~~~~~~~~

A cell is a run of 64-bit words. Byte ``k`` of the cell is bits
``8(k%8)+7 : 8(k%8)`` of word ``k/8``. Bytes 0 to 11 are the header, in which
bit ``8k+j`` of the 96-bit header is bit ``j`` of byte ``k``. The header
structs in ``lfa_pkg`` (``hdr_data_t``, ``hdr_vs_t``, ``hdr_grant_t``,
``hdr_link_t``) give exactly this layout.

A data cell carries ``len`` payload bytes (1 to 256) from byte 12, padded
with zero bytes to ``16g`` bytes, where ``g = ceil(len/16)`` is its number of
granules. The CRC-32 follows the padded payload as 4 bytes, least significant
byte first. A data cell is therefore ``16 + 16g`` bytes, ``2 + 2g`` words (34
words when full). A control cell is the header and the CRC only, 2 words,
with the CRC in bits 63:32 of word 1.

Reserved bits are zero when sent and ignored when received. Node fields are
8 bits wide, their bits above ``NODE_W`` are sent as zero, and only the low
``NODE_W`` bits are compared on receipt. In every cell, ``dst`` is the node
the cell goes to and ``src`` the node that sent it.

.. list-table:: Cell types (``ctype``, header bits 3:0)
   :header-rows: 1

   * - code
     - type
     - scope
     - link credit cost
   * - 0
     - ``DATA``
     - end to end, in its class
     - ``1 + g`` granules of its class
   * - 1
     - ``VOQ_STATE``
     - end to end, source to destination
     - 1 granule of class 3
   * - 2
     - ``GRANT``
     - end to end, destination to source
     - 1 granule of class 3
   * - 3, 4
     - ``LINK_CREDIT``, ``LINK_SYNC``
     - one hop
     - none
   * - 5 to 8
     - ``PARK``, ``PARK_ACK``, ``UNPARK``, ``UNPARK_ACK``
     - one hop
     - none
   * - 9, 10
     - ``LINK_INIT``, ``LINK_INIT_ACK``
     - one hop
     - none
   * - 11 to 15
     - not used, treated as a failed header
     -
     -

.. list-table:: Data cell header (``hdr_data_t``)
   :header-rows: 1

   * - header bits
     - bytes
     - field
   * - 3:0
     - 0
     - ``ctype`` = 0
   * - 5:4
     - 0
     - ``cls``, class
   * - 7:6
     - 0
     - ``epoch`` of the flow
   * - 15:8
     - 1
     - ``dst``
   * - 23:16
     - 2
     - ``src``
   * - 39:24
     - 3, 4
     - ``seq``, sequence number
   * - 47:40
     - 5
     - ``len_m1``, payload bytes minus one
   * - 48
     - 6
     - ``first`` cell of a packet
   * - 49
     - 6
     - ``last`` cell of a packet
   * - 50
     - 6
     - ``aborted``: the packet was ended early (``last`` is also set)
   * - 87:51
     - 6 to 10
     - reserved
   * - 95:88
     - 11
     - ``check``

A packet of one cell has ``first`` and ``last`` both set.

.. list-table:: VOQ_STATE header (``hdr_vs_t``)
   :header-rows: 1

   * - header bits
     - bytes
     - field
   * - 7:0
     - 0
     - ``ctype`` = 1, ``cls``, ``epoch`` as in a data cell
   * - 15:8, 23:16
     - 1, 2
     - ``dst`` (the destination), ``src`` (the source)
   * - 39:24
     - 3, 4
     - ``sent``: next sequence number the source will use
   * - 55:40
     - 5, 6
     - ``demand``: ``sent`` plus the cells queued
   * - 71:56
     - 7, 8
     - ``skip``: start of the returned range ``[skip, sent)``
   * - 72
     - 9
     - ``restart``
   * - 87:73
     - 9, 10
     - reserved
   * - 95:88
     - 11
     - ``check``

.. list-table:: GRANT header (``hdr_grant_t``)
   :header-rows: 1

   * - header bits
     - bytes
     - field
   * - 7:0
     - 0
     - ``ctype`` = 2, ``cls``, ``epoch``
   * - 15:8, 23:16
     - 1, 2
     - ``dst`` (the source of the flow), ``src`` (the destination of the
       flow)
   * - 37:24
     - 3, 4
     - ``grant_edge``, cumulative, in chunks
   * - 38
     - 4
     - ``restart``
   * - 39
     - 4
     - ``restart_ack``
   * - 55:40
     - 5, 6
     - ``sent_edge``: the sent edge the destination holds for the flow
   * - 87:56
     - 7 to 10
     - reserved
   * - 95:88
     - 11
     - ``check``

A VOQ_STATE or GRANT with ``restart`` carries the sender's ``GUARD_TIME`` in
its edge fields instead of edges (see `Restart`_).

.. list-table:: Link-local header (``hdr_link_t``)
   :header-rows: 1

   * - header bits
     - bytes
     - field
   * - 3:0
     - 0
     - ``ctype`` = 3 to 10
   * - 7:4
     - 0
     - reserved
   * - 15:8
     - 1
     - ``link``, the sender's link number
   * - 23:16
     - 2
     - reserved
   * - 39:24, 55:40, 71:56, 87:72
     - 3 to 10
     - ``count[0]`` to ``count[3]``, one 16-bit value per class
   * - 95:88
     - 11
     - ``check``

``count[c]`` is the cumulative credit limit of class ``c`` in
``LINK_CREDIT`` and the cumulative granules sent in class ``c`` in
``LINK_SYNC``. ``LINK_INIT`` and ``LINK_INIT_ACK`` carry the initialisation
number in ``count[0]`` (see `Link initialisation`_). Other link-local cells
carry zero counts.

Header check and CRC
~~~~~~~~~~~~~~~~~~~~

Byte 11 is a CRC-8 over bytes 0 to 10: polynomial 0x07, initial value 0xFF,
no reflection and no final inversion (``lfa_pkg::hdr_check``). Over the
ASCII string ``123456789`` this CRC gives 0xFB.

The CRC-32 is bit-exact with zlib's ``crc32()`` (reflected polynomial
0xEDB88320, initial value 0xFFFFFFFF, final inversion) computed over the
header and the padded payload, that is every byte of the cell before the CRC.

Example: a class 3 data cell from node 1 to node 2, epoch 1, sequence 5, with
a 20-byte payload of bytes 0x00 to 0x13, alone in its packet. It has 2
granules, so 6 words.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - header bytes 0 to 10
     - ``70 02 01 05 00 13 03 00 00 00 00``
   * - header check (byte 11)
     - ``BD``
   * - payload padded to 32 bytes
     - ``00 01 .. 13`` then 12 zero bytes
   * - zlib ``crc32`` of bytes 0 to 43
     - ``0xB237491E``, sent as ``1E 49 37 B2``
   * - words 0 to 5
     - ``0003130005010270``, ``03020100BD000000``, ``0B0A090807060504``,
       ``131211100F0E0D0C``, ``0000000000000000``, ``B237491E00000000``

A control cell example: GRANT from node 2 to node 1, class 3, epoch 1,
``grant_edge`` 1, ``restart_ack`` set, ``sent_edge`` 1 (``STANDING`` 1). Its
header is ``72 01 02 01 80 01 00 00 00 00 00 1C``, its CRC-32 is
``0x80E9109B``, and its words are ``0000018001020172`` and
``80E9109B1C000000``.

Receiving cells
~~~~~~~~~~~~~~~

The receiver frames cells in band. It takes the header at the start of a
cell, and when the check passes it knows the cell's length from ``ctype`` and
``len_m1``. A header whose check fails, or whose ``ctype`` is 11 or above, is
counted in ``HDR_FAIL``. The receiver then hunts word by word for the next
word pair that forms a passing header. ``HUNT_WORD`` counts the words from
the first word of the failed header up to the first word of the next passing
header, which is not counted. A candidate whose first word is a fill word
(every bit set, see `Link initialisation`_) is the exception. It is dropped one
word on without a count, at a cell boundary and in the hunt alike, and it
neither starts a hunt nor ends one. Such a candidate always fails, because
its ``ctype`` is 15, so the exception changes only the counts and never the
framing. A cell whose CRC-32 fails is discarded and counted in
``CRC_FAIL``. A cell that passes but names another node in ``dst`` is
discarded and counted in ``HDR_FAIL``. The data and end-to-end control cells
of a class are held in that class's receive buffer until they move on, and a
cell that arrives with no room left in its class is discarded and counted in
``OVERRUN``. Link credit (below) prevents that unless the far end breaks it.

The receiver compares ``dst`` with ``NODE_ID`` when it takes the header, one
cycle after the header's second word moves at the port, so a ``NODE_ID``
write whose access cycle is that cycle already applies to the header. A
cell whose header arrives before ``NODE_ID`` is written is therefore
misrouted (``HDR_FAIL``), even when its last word arrives after the write.
This holds for ``DATA``, ``VOQ_STATE`` and ``GRANT`` alike, so after a reset
a peer's control cells that name this node count in ``HDR_FAIL`` until
software has written ``NODE_ID`` (link-local cells carry no destination and
never count as misrouted). A misrouted cell counts once, in the cycle after
its last word, when its CRC-32 passes and its link is initialised and not
being cleared, and its link credit is returned like that of any cell that
passes. A misrouted cell whose CRC fails counts in ``CRC_FAIL`` only.

While ``CTRL.enable`` is 0, data cells that name this node are buffered and
passed on as usual. No peer is synchronised while the block is disabled, so
the first check of `Reorder and delivery`_ drops them and counts them in
``RX_RESTART_DROP``. End-to-end control cells that reach a disabled adapter
are discarded without a count, and their credit is returned.

Note that a false lock on payload is possible, because one word in 256 passes
the header check. The false cell then fails its CRC, and its space is settled
only through ``LINK_SYNC``, never from the failed header's class or length.

Link credit
~~~~~~~~~~~

Each direction of each link has credit per class, counted in granules
(16 bytes). A data cell costs ``1 + g`` granules of its class, and VOQ_STATE
and GRANT cost 1 granule of class 3. Link-local cells cost nothing and are
never buffered.

The sender keeps, per class, ``sent[c]`` (granules sent) and ``limit[c]``
(the far end's latest credit limit). The receiver keeps ``rcvd[c]`` (granules
accounted) and ``ret[c]`` (granules returned). All are cumulative 16-bit
counters and wrap, and every comparison uses serial arithmetic.

* The receiver advertises ``limit[c] = LINK_ALLOC[c] + ret[c]`` (mod 2^16)
  in ``LINK_CREDIT``. It sends ``LINK_CREDIT`` when a limit has changed since
  the last one sent, and also every ``LINK_SYNC_PERIOD`` cycles.
* The sender may start a cell of class ``c`` and cost ``k`` when
  ``(limit[c] - sent[c]) mod 2^16`` is at least ``k`` and below 32,768. It
  adds ``k`` to ``sent[c]`` when it starts the cell.
* A cell that passes its CRC adds its cost to ``rcvd[c]`` on arrival and to
  ``ret[c]`` when it leaves the receive buffer. Nothing else returns credit.
  A class 3 data cell may be forwarded ahead of older cells of classes 0 to
  2 on its link, and then leaves the buffer when those have been forwarded
  too.
* The sender sends ``LINK_SYNC`` with its ``sent[c]`` every
  ``LINK_SYNC_PERIOD`` cycles. Because a link delivers in order, the
  receiver then knows that every earlier cell has arrived or been lost. When
  ``rcvd[c]`` is behind the received count, the receiver adds the shortfall
  to both ``rcvd[c]`` and ``ret[c]`` at once.

For example, with ``LINK_ALLOC`` 32 the first ``LINK_CREDIT`` after
initialisation carries 32. A full data cell (17 granules) then leaves 15. If
that cell fails its CRC, the next ``LINK_SYNC`` carries 17, the receiver
finds ``rcvd`` at 0, credits 17, and its next ``LINK_CREDIT`` carries 49.

The allocation sets how fast one class can go on a link. A class has at most
``n = floor(LINK_ALLOC[c] / 17)`` full cells in flight on a link, and the
credit of each comes back one credit round trip ``R`` after the cell starts
(from its first word to the ``LINK_CREDIT`` that returns it). One class in
full cells therefore fills a link only while ``R`` is at most ``34n`` cycles,
and carries the full host rate spread over all links (17/32 of a word per
link and cycle) only while ``R`` is at most ``64n`` cycles. At the reset
allocation of 32 granules ``n`` is 1, so one class fills a link only while
``R`` is at most 34 cycles and gets ``34 / R`` of the link's words beyond
that. These figures are worked out from the rules above, not measured.

An adapter chooses a link for every data and end-to-end control cell. It
uses only usable links (up, initialised, not parked and not draining for a
park) with credit for the class and prefers the one with the least backlog.
Link-local cells go on their own link, ahead of data at a cell boundary.

A class 3 cell (data, GRANT or VOQ_STATE) never waits behind a cell of class
0 to 2 that has not started on a link. At every cell boundary of a link the
adapter starts, in this order, a link-local cell, a class 3 cell and a cell
of class 0 to 2, so class 3 overtakes lower classes at the next cell
boundary. A class 3 cell thus waits on its link at most for the rest of the
cell in transmission (up to 33 words), for link-local cells and for class 3
cells that were ready before it. Each cell of class 0 to 2 is overtaken by
at most one class 3 data cell on its way out, so when every usable link has
such an overtaken cell waiting, a class 3 cell also waits for one of them
(up to 34 more words). For example, with two links each sending a
full class 0 cell, 10 and 20 words from their end, and a second class 0
cell ready for each, a class 3 command starts on the first link within about
10 words plus the adapter's own pipeline, ahead of both waiting class 0
cells. Cells of one class and destination leave on one link in the order of
their sequence numbers, but cells sprayed over several links may arrive in
any order.

When a link starts to drain for a park, the cells already committed to it
are sent, class 3 first, before ``PARK``. When it goes down or is cleared,
they are discarded (see `Link initialisation`_).

Link initialisation
~~~~~~~~~~~~~~~~~~~

Each end keeps, per link, a state ``INIT`` or ``UP``. A link enters ``INIT``
at reset and when ``link_up_i`` rises. Initialising a link ("clearing" it)
sets the transmit counts ``sent[c]`` and limits ``limit[c]`` to 0 and the
receive counts ``rcvd[c]`` and ``ret[c]`` to 0, so the limit advertised
equals the allocation. It also discards every received cell of the link that
has not started onwards and clears the park state. These discards are not
counted, and neither are the cells that a link in ``INIT`` discards. Header
and CRC failures are counted in every state.

* In ``INIT`` an end sends ``LINK_INIT`` as soon as its fill (below) is out
  and again every ``LINK_INIT_TIMEOUT`` cycles, each time with a new
  initialisation number in ``count[0]`` (one more than the last, from 0 after
  reset). It also answers as below, and discards every other cell it
  receives.
* On ``LINK_INIT``, in either state, an end clears the link and sends
  ``LINK_INIT_ACK`` with the received ``count[0]``. If it is ``UP`` it
  follows that with ``LINK_CREDIT``.
* On ``LINK_INIT_ACK`` in ``INIT`` whose ``count[0]`` equals the number of
  the last ``LINK_INIT`` it sent, an end clears the link, goes ``UP`` and
  sends ``LINK_CREDIT``. Any other ``LINK_INIT_ACK`` is ignored.
* Data and end-to-end control cells go only on ``UP`` links with credit.

After reset and whenever ``link_up_i`` rises, an end sends 34 fill words
on the link before anything else. A fill word has every bit set
(``0xFFFFFFFFFFFFFFFF``). The receiver ends a cell only at the length its
header gave, so when an end resets or loses the link in the middle of a
cell, the far end may still be inside that cell. The longest cell is 34
words, so the fill always ends it, and the cut cell then fails its CRC. The
far end drops the rest of the fill without a count (see `Receiving cells`_)
and frames the ``LINK_INIT`` that follows. The repeats of ``LINK_INIT`` and
every other cell go without a fill.

A clean bring-up therefore counts nothing at the far end, and a cut cell
counts once. For example, when the far end still expects 20 words of a full
data cell cut by a reset, the first 20 fill words end that cell
(``CRC_FAIL`` 1) and the other 14 are dropped. When the cut falls between
the two words of a header, that header fails instead (``HDR_FAIL`` 1). Two
adapters that leave reset together count no receive error and do not set
``INT_STATUS.DROP``. The ``LINK_INIT`` after the fill is answered like any
other, so the link is normally ``UP`` again one round trip after the fill.

A clear also discards the cells that the adapter has committed to the link
and not yet started. Their loss is recovered end to end like a cell lost in
the fabric (loss timeout and resync). A cell already in transmission is
finished. When an ``UP`` end clears the link on ``LINK_INIT``, its
``LINK_INIT_ACK`` is the next cell it starts, so every cell after the answer
counts against the new credit and every cell before it against the old.

The echo of the initialisation number matters when a ``LINK_INIT`` repeat
crosses the answer to the previous one. For example, an adapter sends
``LINK_INIT`` 1, times out and sends ``LINK_INIT`` 2, then gets the answer
to 1 and goes ``UP``. The switch element sends cells against the adapter's
first ``LINK_CREDIT``, and only then receives ``LINK_INIT`` 2 and clears its
transmit counts a second time. Had the adapter taken the answer to 1, its
receive counts would now be ahead of the switch's send counts for good.

Because only the answer to the last ``LINK_INIT`` counts, a link comes
``UP`` only when an answer gets back before the next repeat leaves. Software
sets ``LINK_INIT_TIMEOUT`` long enough for that (see `Software rules`_).
The block sets no minimum of its own, because the round trip depends on the
gaskets, the SerDes and the far end, which the block cannot see. A shorter
value is used as written. For example, with 16 cycles on the wire each way
the answer to ``LINK_INIT`` n arrives about 41 cycles after it left, so with
a timeout of 32 every answer finds a newer number sent and the link stays in
``INIT``. Towards a far end that never answers, a value of 0 or 1 repeats
``LINK_INIT`` at every cell boundary.

The ``LINK_INIT`` counter counts every ``LINK_INIT`` received. The ``LINK_STATUS``
register shows which links are ``UP``.

Link parking
~~~~~~~~~~~~

The adapter parks links it does not need, to save power. Parking is on
after reset, and software that wants every link in use clears
``PARK_CTRL.auto``. The park controller aims at a target number of active links ``T`` from
a long running average of link words, with separate park and unpark
thresholds, and never below ``MIN_LINKS`` (at least two). All surplus links
are asked to park in the same cycle, so their drains run in parallel. When
cells in credit keep waiting for link capacity, which a backlog score
measures without waiting for the average to rise, the controller brings back
the links that the host ingress load needs at that moment. A backlog that the
host is no longer feeding, such as the queue left by a burst that has ended,
therefore drains on the links already active.

The load sample of a cycle is the larger of the number of links that moved a
word out (``link_tx_valid_o`` and ``link_tx_ready_i``) and the number that
moved a word in (``link_rx_valid_i`` and ``link_rx_ready_o``). Two averages
follow it. With ``k = LOAD_SHIFT``, ``j = max(k - 6, 0)``, ``f = max(k - 5,
0)``, 32-bit accumulators ``short`` and ``acc`` (reset 0), the short load
``S`` and the average ``A`` (``LOAD_AVG``, 12 bits, reset 0), every clock
edge does, with the values before the edge on the right::

    S     = short >> j
    short = short + (sample << 8) - (short >> j)
    acc   = acc + S - (acc >> k)                  when S >= A
    acc   = acc + (S << (k - f)) - (acc >> f)      when S < A
    A     = min(acc >> k, 4095)

``S`` and ``A`` count in 1/256 of one link's words per cycle. ``S`` settles
on ``256 x sample`` within about ``2^j`` cycles, which takes out the
cell-by-cell noise of the sample. ``A`` follows ``S`` with a time constant of
about ``2^k`` cycles while ``S`` is at or above it, and of about ``2^f``
cycles while ``S`` is below it, so ``A`` rises slowly with a burst and falls
32 times as fast when the load falls. The hysteresis comes from the two
thresholds below, as before. For example, a large-build adapter
at a steady 10% of host line rate moves about 0.43 link words per cycle in
each direction, so ``S`` and ``A`` settle near 110. The sample of a cycle
enters ``short`` at the second clock edge after it, ``acc`` at the third and
``A`` at the fourth.

The host load ``H`` counts host ingress beats in the same units. The host
sample of a cycle is 1 when a beat moves at the host ingress port
(``s_axis_tvalid_i`` and ``s_axis_tready_o``) and 0 otherwise. A beat is
worth ``W = 34 x BEAT_BYTES`` (1,088 in the large build and 544 in the small
one), which is its link words in 1/256 with the two header words of every
32-word cell. With a
32-bit accumulator ``host`` (reset 0), every clock edge does::

    H     = host >> f
    host  = host + W x host_sample - (host >> f)

so ``H`` settles on ``W`` times the fraction of cycles with a beat, over
about ``2^f`` cycles. The host sample of a cycle enters ``host`` at the
second clock edge after it.

From ``A`` and ``H`` three link counts follow, with ``P = PARK_LOAD``,
``U = UNPARK_LOAD`` and ``M = MIN_LINKS``. ``n_up`` is the smallest ``n``
from 1 to ``NUM_LINKS`` with ``A <= n x U`` (``NUM_LINKS`` if there is none),
raised to ``M`` if it is smaller, ``n_down`` is the same with ``P``, and
``n_host`` is the same with ``H`` and ``U``. All three are registered, one
edge after ``A`` and ``H``. The controller also counts how many
cycles ``cell_wait`` (a cell in credit waiting for link capacity, see the
unit connections) has kept its value, from 1 in the first cycle of a new
value up to ``UNPARK_WAIT``, and this count and the registered ``cell_wait``
are updated at every edge.

The backlog score ``B`` (reset 0) rises and falls with the cells that wait.
With ``L = 4 x UNPARK_WAIT``, at every edge ``B``

* grows by one when ``cell_wait`` is high and ``B`` is at most ``L``,
* becomes 0 when ``cell_wait`` is low and has been low for ``UNPARK_WAIT``
  cycles,
* falls by one when no cell in credit is offered to ltx (``cell_offer`` low)
  and ``B`` is above 0,
* and holds otherwise.

A cycle in which a link takes a cell (``cell_offer`` high, ``cell_wait``
low) therefore leaves ``B`` where it is, and ``B`` stops at ``L + 1``.
``T`` resets to ``NUM_LINKS`` and at every edge takes the first of these that
applies, using the values before the edge:

1. ``NUM_LINKS`` while ``PARK_CTRL.auto`` is 0;
2. ``n_host`` when ``T`` is below it and a backlog report starts, that is
   when ``cell_wait`` has been high for ``UNPARK_WAIT`` cycles or ``B`` is
   above ``L``, and neither held at the edge before;
3. ``n_up`` when ``T`` is below it;
4. the larger of ``n_down`` and ``n_host`` when ``T`` is above it,
   ``cell_wait`` has been low for ``UNPARK_WAIT`` cycles and ``B`` is 0;
5. ``T`` unchanged.

The limit ``L`` has to lie above the score of the longest burst at low load.
With ``UNPARK_WAIT`` at 2,048, ``L`` is 8,192, while two links take 4,096
cycles to carry one 64 KB packet and its cells wait in about 3,900 of them.
Two links kept busy with full cells wait in 32 of every 34 cycles, so ``B``
passes ``L`` about 8,700 cycles after the cells start to wait. The test
``park_backlog_unpark`` (``make test-top``) offers 75% of host rate to two
links and expects a third link back within 10,000 cycles of the first host
beat. At 75% of host rate ``H`` is about 816, so ``n_host`` is 5 and five
links come back.

A report acts only in its first cycle, so a burst that arrives while an
old backlog drains does not bring links back. After a backlog unpark ``T``
does not fall below ``n_host`` while the host keeps up its load, so the
links stay up while ``A`` catches up with the load. ``B`` is cleared once no
cell has waited for ``UNPARK_WAIT`` cycles, and then ``T`` can fall at the
next edge.

Links that are down count as parked for ``T`` only. ``PARK_STATUS`` shows a
down link as neither parked nor usable, so an active link that goes down
sets no ``PARK`` cause. The available links have ``link_up_i``
set and their ``PARK_MASK`` bit clear, and the ``T`` lowest-numbered
available links are kept. At every edge the park request of link ``l``
becomes ``link_up_i[l]`` and not kept, from ``T`` and the inputs before the
edge. ``PARK_MASK`` parks a link whatever the load and whatever
``PARK_CTRL.auto``, and it may take the number of active links below
``MIN_LINKS``. For example, with eight links up, no traffic and reset
values, links 2 to 7 are requested in one cycle, ``UNPARK_WAIT`` (2,048)
cycles after reset or after ``cell_wait`` last fell.

To park a link, the adapter stops choosing it for new cells, waits until the
far end has returned the credit of every class (``limit[c] - sent[c]`` is
back to the allocation seen at initialisation), and sends ``PARK``. The far
end stops sending cells on the link, sends ``PARK_ACK`` after its last cell,
and from then on sends nothing on that link. The adapter keeps receiving
until ``PARK_ACK``. To unpark it sends ``UNPARK``, the far end answers
``UNPARK_ACK`` and both directions are usable again. A park cell that is not
answered within ``LINK_INIT_TIMEOUT`` cycles is sent again, and the far end
answers a repeat again. The adapter initiates every park and unpark, and it
ignores ``PARK`` and ``UNPARK`` it receives. A link that loses ``link_up``
is unusable at once, and after initialisation it starts unparked.
``LINK_SYNC`` and ``LINK_CREDIT`` are not sent on a parked link.
``PARK_STATUS`` shows the parked, usable and requested links and ``T``, and
the ``PARK_DONE``, ``UNPARK_DONE`` and ``PARK_RETRY`` counters count the
handshakes.

The allocation seen at initialisation is the limit carried by the first
``LINK_CREDIT`` that arrives after the link was cleared. No cell can be sent
before it, so ``sent[c]`` is 0 at that point.

The handshake follows these rules, which the park model checks:

* From sending ``PARK`` until ``UNPARK_ACK`` arrives, the adapter sends only
  ``PARK``, ``UNPARK`` and link initialisation cells on the link. In
  particular it sends no ``LINK_CREDIT`` or ``LINK_SYNC``, and after
  ``UNPARK_ACK`` it sends ``LINK_CREDIT`` before any data.
* A repeat is sent when no answer has come for between ``LINK_INIT_TIMEOUT``
  and twice ``LINK_INIT_TIMEOUT`` cycles, and is repeated in the same way
  until answered. A repeat whose time-out falls in the cycle in which the
  answer is taken may still be sent (for example a ``PARK`` that starts one
  cycle after the last word of the ``PARK_ACK`` that was taken), and its own
  answer is then ignored. The far end answers every ``PARK`` and ``UNPARK`` it
  receives, in the order received, and parks or unparks again each time. In
  ``INIT`` it discards them.
* The adapter takes ``PARK_ACK`` only while it waits for one, and
  ``UNPARK_ACK`` only while it waits for one. Any other answer is a repeat
  of an older one and is ignored. Because each direction delivers in order,
  an answer that the adapter takes always answers a cell sent in its current
  wait.
* The adapter changes its mind only at a settled point. A park request
  withdrawn while ``PARK`` waits for its answer is followed by ``UNPARK``
  once ``PARK_ACK`` has come. A park request that returns while ``UNPARK``
  waits for its answer starts a new drain once ``UNPARK_ACK`` has come. A
  request withdrawn during the drain, before ``PARK`` was sent, ends the
  drain at once and nothing is sent.
* Once ``UNPARK`` has been sent, the adapter receives every cell on the link
  normally, even before ``UNPARK_ACK``. The far end is unparked as soon as
  ``UNPARK`` arrives, and its ``UNPARK_ACK`` may be lost, so its cells can
  arrive first. Between ``PARK_ACK`` and sending ``UNPARK`` no cell arrives.
* Clearing the link, at either end, ends parking at that end. A
  ``LINK_INIT`` received on a parked link is answered like any other, and the
  adapter then drains and parks the link again if parking is still asked.

For example, the adapter sends ``PARK`` and then, after a timeout, a second
``PARK``. The answer to the first parks the link. The park request is then
withdrawn, so the adapter sends ``UNPARK``. The answer to the second ``PARK``
arrives next and is ignored, and the link is usable again when
``UNPARK_ACK`` arrives.

Settings for low load
~~~~~~~~~~~~~~~~~~~~~

The reset values meet the power target, which asks for at most two active
links 20 us (6,667 cycles) after a load of 10% of line rate starts, in
packets of 64 B to 64 KB, without any write by software. ``T`` falls only
after ``cell_wait`` has been low for ``UNPARK_WAIT`` cycles, and every cell
that waits during the first packet starts that count again. The values and
their reasons:

.. list-table::
   :header-rows: 1

   * - register
     - reset value
     - reason
   * - ``PARK_CTRL``
     - 1
     - parking works from reset on
   * - ``MIN_LINKS``
     - 2
     - the target allows two active links
   * - ``PARK_LOAD``
     - 128
     - ``n_down`` is 2 while ``A`` stays at or below 256
   * - ``UNPARK_LOAD``
     - 192
     - a third link comes back when ``A`` passes 384, that is when two links
       have been 75% busy over the average, well above any burst at 10% load
   * - ``LOAD_SHIFT``
     - 15
     - ``A`` rises over about 32,768 cycles, about three packet times at 10%
       load, so a 64 KB packet moves it by about 64, and falls over about
       1,024 cycles, with ``S`` over 512. It starts from below when the load
       starts, so it need not settle within the 20 us.
   * - ``UNPARK_WAIT``
     - 2,048
     - a 64 KB packet takes 2,048 cycles at line rate, so the surplus links
       park within about 4,300 cycles even when the load starts with the
       largest packet. The backlog limit ``L`` is then 8,192.

After a phase of full load ``A`` has to fall below 256 before the surplus
links can park. At full line rate each direction moves about 4.25 link words
per cycle, so after a long phase ``S`` and ``A`` settle near 1,090. When the
load then falls to 10%, ``S`` falls below ``A`` within a few hundred cycles
and ``A`` follows it with the short time constant, so it passes 256 about
2,600 cycles after the load fell (worked out from the formulas with a steady
``S`` target of 110, not run), and the surplus links park inside the 20 us.
This is the case when the links were all active during the full load. When
the full load started with the links parked, it runs on two links and
leaves a backlog in the ingress buffer. Once the load has fallen to 10%,
``H`` is near 110 and ``n_host`` is 2, so when ``B`` passes ``L`` the backlog
keeps draining on the two active links. A report that starts during a large
packet counts that packet in ``H``, however, and brings back links that the
load after it does not need (four at seed 118 of ``park_after_full_load``,
``make test-long``). They park again once no cell has waited for
``UNPARK_WAIT`` cycles.
Note
also that ``A`` counts link words, and two links move at most two words per
cycle, so ``A`` cannot pass 512 while only two links are active. With the
values above the average alone would bring back a third link only after a
long saturation, and it is the backlog score that brings back the links of
the host load after about 8,700 cycles.

End-to-end credit
-----------------

A flow is the traffic from one source node to one destination node in one
class. The source keeps one virtual output queue (VOQ) per destination and
class, and the destination keeps one reorder context per source and class.

Sequence numbers and chunks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The source gives each cell of a flow a 16-bit sequence number when it takes
the cell from the VOQ to send it, not when the packet is written. Numbers
start at 0 after each restart of the flow and go up by one per cell. Cell
``s`` belongs to chunk ``s >> 2`` (14 bits) and uses slot ``s & 3`` of that
chunk at the destination. A chunk is 4 cell slots (1 KB), and credit is
counted in chunks, so every cell uses a whole slot whatever its length.
Sequence numbers are compared in 16-bit and chunk numbers in 14-bit serial
arithmetic (``seq_lt``, ``chunk_lt``).

The destination gives credit as a grant edge ``G`` in chunks, cumulative per
flow. The source may send cell ``s`` only while ``chunk_lt(s >> 2, G)``.

Source side
~~~~~~~~~~~

Per VOQ the source keeps ``N`` (next sequence number), ``G``, and the
demand, which is ``N`` plus the cells queued. It reports them in VOQ_STATE
(``sent`` = ``N``, ``demand``, ``skip`` = ``N`` except on a credit return).
A VOQ_STATE is sent for a VOQ:

a. when the demand has moved at least one chunk (4 cells) past the last
   demand reported,
b. when ``N`` enters the last granted chunk while cells are still queued,
c. when the queue becomes empty,
d. on a credit return (below),
e. from a background sweep, once every ``RESYNC_PERIOD`` cycles for every
   active VOQ. A VOQ is active when it holds cells, when its last reported
   demand differs from its demand, when its sent edge is unconfirmed (below),
   or when a restart is pending.

Only the first of (a) and (b) in a chunk sends a message, so a steady flow
costs at most one VOQ_STATE per chunk of demand or of the sent edge,
whichever moved more, plus the sweep. When the host writes faster than the
links carry, that is more than one per chunk sent. The sweep starts a lap
over all VOQs at most once every ``RESYNC_PERIOD`` cycles and sends at most
one VOQ_STATE per VOQ in each lap, so one VOQ's visits are at most
``RESYNC_PERIOD + 4 x NUM_VOQ`` cycles apart.

Confirmation. Every GRANT carries in ``sent_edge`` the sent edge that the
destination holds for the flow. The source marks a VOQ's sent edge confirmed
when it takes a GRANT of the current epoch of a synchronised flow, without
``restart`` or ``restart_ack``, whose ``sent_edge`` equals the VOQ's ``N``.
This holds whether or not the GRANT's edge is newer. The mark is cleared
whenever ``N`` moves (a cell is numbered, or a credit return moves it), and
set by a restart, an adopt or a disable of the destination, which leave
``N`` at 0. A GRANT and a cell numbered in the same cycle leave the VOQ
unconfirmed. Because the destination's sent edge never falls within an
epoch, a confirmed VOQ needs no more reports for its sent edge.

So the sweep reports an empty VOQ at every resync visit until a GRANT
confirms its sent edge, however many of these reports are lost. Without the
repeat, a flow whose last data cell and emptying VOQ_STATE are both lost
would leave its destination with no evidence of the missing cell until the
source sends again in that flow. For example, a class 3 flow stops at ``N`` =
0x0043, and its last cell 0x0042 and the emptying VOQ_STATE are lost. The
next resync visit reports ``sent``, ``demand`` and ``skip`` all 0x0043. If
that report is lost as well, the visit after it sends the same report again,
and so on. The first report that arrives is answered with ``sent_edge``
0x0043, and from then on the VOQ is not reported until ``N`` moves or a cell
is queued. Without loss the emptying report's answer normally confirms the
VOQ before the next visit, and at most one repeat is sent when the visit
comes before the answer.

The sent edge of a report counts only cells handed to the link transmitter,
so an emptying report built while the last cell still waits in the
transmitter's input stage carries an edge one cell short. Its answer then
does not confirm ``N``, and the next resync visit reports the final edge.

When a new cell is enqueued at the time of a resync visit, the report carries
the demand with or without it, and the VOQ is reported again because it
holds cells. A credit return (d) that is not confirmed is repeated with its
returned range: while ``N`` is still the edge the return moved it to and the
queue is empty, the repeat carries ``skip`` at the old ``N``. For example, a
class 0 flow at ``N`` = 0x0106 returns ``skip`` 0x0106 and ``sent`` 0x0108.
If that VOQ_STATE is lost, every resync visit sends the same ``skip`` and
``sent`` until a GRANT with ``sent_edge`` 0x0108 arrives. Once a cell is
numbered from 0x0108, reports carry ``skip`` equal to ``sent``. A
disabled destination is sent no reports, and its flow starts again through a
restart when it is enabled (see `Restart`_), so a report lost before or
during the flush of a disabled destination's VOQs is not repeated.

A GRANT is taken only if its edge is newer, ``chunk_lt(G, grant_edge)``,
and only if it carries the current epoch of a synchronised flow. An older or
equal edge is ignored, which settles a resync that races a newer grant.

Credit return: when a VOQ has been empty for ``IDLE_TIME``
cycles and ``N`` lies inside a granted chunk (``N & 3`` not 0 and
``chunk_lt(N >> 2, G)``), the source moves ``N`` up to the next multiple of
4 and sends VOQ_STATE with ``skip`` = old ``N`` and ``sent`` = new ``N``.
``CREDIT_RETURN`` counts it, and each repeat of it (below) as well. The
destination marks the numbers in
``[skip, sent)`` as returned, and the egress steps over them silently, inside
a packet or between packets, because no cell ever carried them. For example,
a class 0 flow at ``N`` = 0x0106 that goes idle sends ``skip`` 0x0106 and
``sent`` 0x0108, and its next cell is 0x0108.

Class 3 returns credit in this way only to a destination that keeps no
standing credit. The source learns this from the ``sent_edge`` of the
``restart_ack`` it adopted, which carries the destination's ``STANDING``,
and keeps one bit per destination. With standing credit the partly used
chunk of an idle class 3 flow is its standing chunk, and a return would only
make the next command wait a round trip for the renewal. With ``STANDING`` 0
the idle flows of several sources would otherwise keep their partly used
chunks and fill ``CLASS_POOL[3]``, and a further source would never be
granted a chunk.

Class 3 needs no request round trip. After a restart its grant edge starts
at ``STANDING`` chunks (the standing credit), and the destination renews it
as the chunks drain. While the spare rule below holds a restart's standing
chunks back, the answer carries a lower edge and the rest follows in later
GRANTs.

Scheduling at the source: class 3 has strict priority, classes 0 to 2 share
by deficit round robin with ``DWRR_QUANTUM[c]`` bytes per round, and within
a class the eligible destinations are served round robin. A VOQ is eligible
when it holds a cell, is in credit, its flow is synchronised, and some
usable link has credit for its class.

Destination side
~~~~~~~~~~~~~~~~

Per context the destination keeps ``G``, the demand edge ``D`` and the sent
edge. A received VOQ_STATE of the current epoch raises ``D`` and the sent
edge to the received values when those are newer in serial arithmetic, so a
late VOQ_STATE never lowers them. Every VOQ_STATE is answered with a GRANT
carrying the current ``G`` of its class, and VOQ_STATEs of one context that
arrive before that answer is built may share one GRANT. Every GRANT of a flow, answer or
not, carries in ``sent_edge`` the sent edge held for the flow when the GRANT
is built (0 before the first VOQ_STATE of the epoch). A VOQ_STATE of another
epoch from a synchronised source is dropped and counted in ``STALE_VS``. A
repeated VOQ_STATE of the current epoch whose edges the destination already
holds is not stale. It changes neither edge and is granted nothing more, and
only its GRANT answer is sent. Its returned range, if any, marks only slots
that are still empty and whose chunk is still held, so a repeated credit
return changes nothing once the first has arrived.

The destination grants one chunk at a time per cycle, raising ``G`` by one
and reserving one free chunk of its reorder buffer. A GRANT message carries
the cumulative ``G`` and may cover several chunks. A chunk is granted to a
context only when all of these hold:

* a chunk of the reorder buffer is free, so granted space never exceeds free
  reorder space and no cell is ever dropped for lack of room,
* more than ``SPARE_CHUNKS`` (12) chunks of the reorder buffer are free,
  unless the grant is an owner's next chunk or renews standing credit, or
  the configuration leaves room (below),
* the pacer allows it (below),
* at least ``SOURCE_CAP`` cycles have passed since the last grant to the
  same source (0 means no cap),
* the context wants it: its demand edge is above ``4G``, or for class 3 the
  standing rule below applies,
* the class pool has room (below).

Contexts are served in this order: class 3 first, then the owners of the open
egress packets of classes 0 to 2, then every other context round robin.

Held chunks. A context holds the chunks from ``E >> 2`` up to ``G``, so it
holds ``G - (E >> 2)`` chunks. A chunk is granted with ``G`` and stops being
held when ``E`` passes its end, or when a restart flushes the context. The
pools and the standing credit below count held chunks. The space of a chunk
in the reorder buffer comes back later than that, once the last of its
released cells has left for the egress port. While ``m_axis_tready_i`` is
low, a chunk can thus be no longer held and still take space.

Class 3 keeps ``STANDING`` chunks of standing credit per enabled peer,
outside the pools. It is granted without a request and renewed while
``G - (E >> 2)`` is below ``STANDING``, where ``E`` is the next sequence
number the context expects. Beyond the standing credit, class 3 is granted on
demand like the other classes, from ``CLASS_POOL[3]``, ahead of the other
classes and inside the source cap. A babbling class 3 source is thus held to
what its demand and the cap allow.

For example, with ``STANDING`` 1 a class 3 packet of 10 cells starts on the
standing chunk 0 (cells 0 to 3). When cell 3 is released, ``E`` becomes 4,
the context holds no chunk, and chunk 1 is granted at once. This holds also
when the host has stopped the egress port in the middle of cell 3, because
the renewal does not wait for the space of chunk 0.

Pools: the contexts of class ``c`` together hold at most ``CLASS_POOL[c]``
chunks beyond the standing credit. For classes 0 to 2, the contexts that do
not own the class's open egress packet together hold at most
``CLASS_POOL[c] - OWNER_RESERVE``, so an owner never waits for a chunk behind
contexts that cannot drain before its packet ends. While the class has an
owner they also never take the last chunk of the pool, which matters when
``OWNER_RESERVE`` is 0. The same holds for class 3 while ``STANDING`` is 0:
the contexts that do not own the open class 3 packet hold at most
``CLASS_POOL[3] - 1`` chunks. With ``STANDING`` above 0 the owner of class
3 needs no pool chunk, because its standing credit is renewed.

Owner's next chunk. The owner of an open egress packet whose ``G`` equals
``E >> 2`` holds no chunk, so its next cell has no credit. For classes 0 to
2, and for class 3 with ``STANDING`` 0, it is granted when it has demand. For
class 3 with ``STANDING`` above 0 it is granted by the standing rule. The
pool always has room for this grant, because the other contexts leave one
chunk of the pool to the owner.

For example, with ``OWNER_RESERVE`` 0 and ``CLASS_POOL[0]`` 2, the owner of
class 0 pauses at a chunk boundary and holds no chunk. Another source asks for
8 cells of class 0 and is granted one chunk only. When the owner asks again,
the second chunk of the pool goes to the owner.

Spare chunks. The space for that grant can still be missing, because chunks
that are no longer held but still wait for the egress port take space
outside every pool and standing credit. At most 8 such chunks exist at a
time. As long as ``sum(CLASS_POOL) + STANDING x (enabled peers)`` is at most
``ROB_CHUNKS - 8``, they always fit, and the ``SPARE_CHUNKS`` condition does
not apply. Above that, every grant other than a standing renewal and an
owner's next chunk leaves ``SPARE_CHUNKS`` chunks free. This includes the
standing chunks that a restart grants, because they add held chunks where a
renewal only replaces one that was passed. These cover the 8 chunks and
one next chunk for each of the four owners. For example, with 16 enabled peers
in the small build at reset values, the pools and standing credit add up to
32, so the other contexts stop granting with 12 of the 32 chunks free.

So with the software rules below met, an owner gets the chunk its next cell
needs without waiting for the egress port, host back-pressure alone never
ends a packet, and a grant never exceeds free reorder space. This holds also
when peers are enabled while the pools are full. Their first standing chunks
then wait until more than ``SPARE_CHUNKS`` chunks are free.

Pacing: a grant costs 1,024 bytes of tokens, and when the space of the chunk
comes back the bytes it did not carry are refunded. Tokens accrue at
``PACER_RATE / 16`` bytes per cycle. Over any window of ``W`` cycles the bytes
granted minus the bytes refunded stay below ``PACER_RATE x W / 16`` plus 8 KB.
Class 3 takes tokens first and may run a small debt.

Pool settings at reset. At reset the pools and the standing credit of every
peer fill the reorder buffer exactly (4 x 16 + 64 = 128 chunks in the large
build, 4 x 4 + 16 = 32 in the small one), so the software rule holds with
every peer enabled, and a pool can only grow at the cost of another.
``OWNER_RESERVE`` splits each pool of classes 0 to 2 between the owner and
the other contexts, and each side needs enough chunks to cover the credit
round trip. That runs from a GRANT through the source and the fabric to the
release of the chunk's last cell and on to the next GRANT. In the large
build with the 16-cycle switch model it takes about 90 cycles. The GRANT
spends 17 cycles in the fabric, the source needs 16 more to the first data
word, a cell of 64 bytes spends 25 in the fabric, and the last cell of the
chunk leaves the egress about 19 cycles after it arrived, the next GRANT
about 8 cycles later (link and egress traces, ``+trace_links
+trace_egress``, of ``egress_small_cells`` at large seed 276, ``make
test-top``).

.. list-table::
   :header-rows: 1

   * - register
     - reset, large [small]
     - reason
   * - ``CLASS_POOL[c]``
     - 16 [4]
     - the four pools and one standing chunk for each of the 64 [16] peers
       add up to ``ROB_CHUNKS``
   * - ``OWNER_RESERVE``
     - 4 [2]
     - In the large build the owner of a packet of full cells gets 4 chunks,
       128 beats, which covers a round trip of up to 128 cycles. The other
       contexts keep 12 chunks, 48 cells. A source of one-cell packets never
       owns its class, and with 64-byte packets its 48 cells are 96 beats,
       which keeps the egress busy over a round trip of up to 96 cycles. In
       the small build the owner's 2 chunks are 128 beats of full cells, and
       the other contexts keep 2 chunks, 32 beats of 64-byte packets, so a
       source of such packets fills only about a third of the egress there
       (35% in a run of ``egress_small_cells`` on the small build of ``make
       test-top`` at seed 276, outside the test list).

Reorder and delivery
--------------------

Each context keeps ``E``, the next sequence number it expects, and the
chunks granted to it in grant order. Each slot of a granted chunk is in one
of these states: empty, filling (header accepted, payload still being
written), arrived, lost, or returned.

An arriving data cell is checked in this order, and the first failing check
drops it and counts it:

.. list-table::
   :header-rows: 1

   * - check
     - counter
   * - the source is enabled, synchronised and not restarting
     - ``RX_RESTART_DROP``
   * - ``epoch`` is the flow's current epoch
     - ``EPOCH_DROP``
   * - ``seq`` lies in ``[E, E + 1024)``
     - ``OUT_OF_WINDOW``
   * - chunk ``seq >> 2`` is granted and held
     - ``NO_CHUNK``
   * - the slot is not lost
     - ``LATE_DROP``
   * - the slot is empty
     - ``DUPLICATE``

A dropped cell never touches another cell's slot. The egress releases
cells of a context in sequence order, and ``E`` moves past a cell in the
cycle in which egress releases it into its output queue. That queue holds up
to four cells of classes 0 to 2 and two of class 3, counting the cell being
read, and up to four more beats lie between the buffer and the port, so
``E`` can lead the port by that much. A second copy of a cell that has been
released but has not yet left the port therefore counts in
``OUT_OF_WINDOW``, not in ``DUPLICATE``. Returned slots are stepped over.
When ``E`` passes the end of a chunk and no slot of that chunk is filling,
the chunk is no longer held, and its space comes back once the output queue
has finished with its last slot.

Loss timeout
~~~~~~~~~~~~

A context waits for cell ``E`` only on evidence that it was sent: a later
slot is filling or has arrived, or the sent edge from VOQ_STATE is above
``E``. A host that pauses in mid-packet is not a loss. When a context has
waited for ``LOSS_TIMEOUT`` cycles, cell ``E`` is marked lost, ``LOST_CELL``
counts it, and ``E`` moves on. The timeout fires no earlier than
``LOSS_TIMEOUT`` cycles and no later than ``LOSS_TIMEOUT + 2 x NUM_NODES x
4`` cycles after the evidence appears. A slot is never marked lost while it
is filling, nor at or beyond the grant edge (``seq >> 2`` not below ``G``).

The last cell of a flow has no later cell behind it, so its only evidence is
the sent edge. When the VOQ_STATE that carried that edge is lost as well, the
source's resync repeat (see `Source side`_) brings it. For example, a class 0
flow stops at ``N`` = 0x0208, and both its last cell 0x0207 and the emptying
VOQ_STATE are lost. The repeat reports ``sent`` 0x0208, cell 0x0207 is marked
lost one loss timeout later, its packet ends as below, ``E`` moves to 0x0208
and chunk 0x081 is freed. When the emptying report and the next ``k``
repeats are all lost, the chunk is freed no later than
``(k + 1) x (RESYNC_PERIOD + 4 x NUM_VOQ) + LOSS_TIMEOUT + 2 x NUM_NODES x 4``
cycles plus the fabric delay after the emptying report. For ``k`` = 0 that is
less than two resync periods at the reset values.

After a lost cell, the context drops its cells up to the next cell with
``first`` set, and counts them in ``ORPHAN_DROP``. If the context's packet
had started on egress, it ends with a null beat and ``cut_short``. Marking a
slot lost moves ``E`` past it, so a cell that arrives for that slot later
fails the window check and counts in ``OUT_OF_WINDOW``. ``LATE_DROP`` counts
only a cell that meets the mark in the race given under `Concurrent events`_.

Missing cells in a row are marked one at a time, because the wait starts
again when ``E`` moves. Each is marked after its own timeout and counted in
``LOST_CELL``, also when it lies in the range dropped after an earlier loss.
A missing first cell of the next packet is therefore counted like any other,
so every packet that is cut short or never delivered has a ``LOST_CELL`` or
``OWNER_IDLE`` count of its own once its context has evidence. For example,
if the last cell of one packet and the single cell of the next are both lost
and a later cell of the flow arrives, ``LOST_CELL`` counts 2 after about two
loss timeouts, ``CUT_SHORT`` counts 1, and the second packet is not
delivered.

Owner idle timeout
~~~~~~~~~~~~~~~~~~

The context whose packet holds an egress class is its owner. If the owner
has released no cell for ``OWNER_IDLE`` cycles while its next cell has not
arrived, the packet ends with a null beat and ``cut_short``, ``OWNER_IDLE``
counts it, the class is free for other packets, and the context drops its
cells up to the next first cell (``ORPHAN_DROP``). The timer runs from the
release of the owner's last cell into the output queue (see `Reorder and
delivery`_), which leads that cell's last beat at the port by its own beats
and the beats queued ahead of it. The null beat therefore leaves at least
``OWNER_IDLE`` cycles after that release, which can be fewer than
``OWNER_IDLE`` cycles after the last data beat at the port, by up to that
lead. Back-pressure on
``m_axis_tready_i`` never starts this timer, because the next cell has
arrived. The reset value is the largest, far longer than any host pause.

Restart
-------

A restart brings the source and destination ends of a flow pair (source
``s`` to destination ``d``, all four classes together) back into step. The
destination finishes every restart and gives it a new 2-bit epoch. Data
cells and end-to-end control cells carry the epoch, and a cell from another
epoch is dropped, so a stale cell from before a restart never lands in the
new flow.

After reset, after ``CTRL.enable`` is set, and when a peer's bit in
``PEER_MASK`` is set, the adapter treats that peer as unsynchronised in both
directions. ``TX_SYNC`` and ``RX_SYNC`` show the synchronised peers. While a
peer is unsynchronised at the source, no data is sent to it. While it is
unsynchronised at the destination, data from it is dropped.

Three messages take part, all with ``cls`` 3:

.. list-table::
   :header-rows: 1

   * - message
     - sent by
     - fields
   * - VOQ_STATE with ``restart``
     - the source, to ask for a restart
     - ``epoch`` = the source's current epoch (0 after reset), ``sent`` 0,
       ``demand`` = bits 15:0 and ``skip`` = bits 19:16 of the source's
       ``GUARD_TIME``
   * - GRANT with ``restart``
     - the destination, to make the source ask
     - ``epoch`` 0, ``sent_edge`` = bits 15:0 and ``grant_edge`` = bits 19:16
       of the destination's ``GUARD_TIME``
   * - GRANT with ``restart_ack`` (the answer)
     - the destination
     - the new epoch, ``grant_edge`` = current class 3 edge, ``sent_edge``
       = the destination's ``STANDING``

Every other class starts at ``G`` = 0 and is granted on demand.

Two adapters may hold different values of ``GUARD_TIME``. Each end times
its guard with the smaller of its own value and the one its peer sends in
the restart message, and this smaller value is called the window below.
For example, an adapter with ``GUARD_TIME`` 6,000 that receives a VOQ_STATE
``restart`` carrying 900 uses a window of 900 cycles for that source.

Normal restart
~~~~~~~~~~~~~~

1. The source zeroes its sequence counters and grant edges for ``d``, drops
   at dequeue the rest of every packet it had started towards ``d``
   (counted in ``TX_RESTART_DROP``), and sends VOQ_STATE with ``restart``,
   again at every visit of the resync sweep (see `Source side`_, item e)
   until it is answered, so the first repeat can come less than
   ``RESYNC_PERIOD`` cycles after the first message.
   ``RESTART_SENT`` counts every one sent.
2. The destination that receives it flushes the four contexts of ``s``: the
   open egress packets from ``s`` end with a null beat and ``cut_short``
   (counted in ``CUT_SHORT`` and ``RESTART_CUT``), buffered cells are discarded (``FLUSH_DROP``), and their chunks are freed.
   It waits ``DRAIN_TIME`` cycles and clears ``E`` and ``G``. It takes as
   the new epoch its previous epoch plus one (mod 4), plus one more if that
   equals the epoch in the VOQ_STATE, so the new epoch never equals the one
   the source has been using. The previous epoch is 0 after reset. It grants
   the standing class 3 credit, answers with GRANT ``restart_ack``, and
   starts the guard time. ``RESTART_DONE`` counts it.
3. A restarting source that receives ``restart_ack`` with an epoch other
   than its own current one adopts it, starts from sequence 0, and starts
   its guard time. Its current epoch is 0 after reset.

For example, a flow in epoch 2 whose source resets: the source sends
VOQ_STATE ``restart`` with epoch 0 after its hold-off, the destination takes
3 (2 + 1, and 3 is not 0), and the source adopts 3.

Special cases
~~~~~~~~~~~~~

Guard time. A VOQ_STATE with ``restart`` that reaches a synchronised
destination within the window of its last answer, and whose epoch is not
the destination's current epoch, is a repeat. The window is the smaller of
the destination's ``GUARD_TIME`` and the value in the VOQ_STATE. The answer
is sent again, with the same epoch and the current class 3 edge, nothing is
flushed, and the guard time starts again. ``RESTART_REPEAT`` counts it.
Any other VOQ_STATE ``restart`` starts a new restart. Because every answer
restarts the guard, every repeat that the source sent before it saw an
answer arrives inside the window, even when spraying puts it behind cells
of the new epoch. A repeat always carries the epoch the source had before
the answer, and the answer never has that epoch, so a VOQ_STATE ``restart``
with the destination's current epoch comes from a source that had adopted
it and is always new.

The window uses the smaller guard time because a source's hold-off and
the time a peer stays disabled follow that source's own ``GUARD_TIME``.
With the destination's value alone, an adapter with ``GUARD_TIME`` 6,000
would take the restart of a peer with 900 that was reset, or disabled in
``PEER_MASK`` for 900 cycles, for a repeat. It would answer a reset peer
with the old epoch and grant edge, so the peer's new cells would land in the
old context, and it would answer a re-enabled peer with the epoch the peer
already holds, which the peer ignores, so the two would never synchronise.

Hold-off. After its own reset an adapter waits ``2 x GUARD_TIME`` cycles
before it takes part in any restart, as a source and as a destination. Until
then it sends no VOQ_STATE or GRANT with ``restart``, ignores every GRANT,
and ignores every VOQ_STATE. The timer starts when the reset ends and runs
whether or not the block is enabled. The hold-off lets every message from
before the reset, and every answer to one, leave the fabric first. Without
it, a second source reset within the guard time is taken for a repeat and
two packets are spliced, and a repeat from before a destination reset starts
a restart that the source never sees.

Destination reset. After its hold-off, a destination sends GRANT with
``restart`` to each enabled peer, again every ``RESYNC_PERIOD`` cycles,
until that peer's VOQ_STATE with ``restart`` arrives. A synchronised source
that receives it starts at step 1, unless it adopted an epoch from that
destination less than a window earlier. The window is the smaller of the
source's ``GUARD_TIME`` and the value in the GRANT.

Unsynchronised peers. A VOQ_STATE without ``restart`` from a source that is
not synchronised at the destination, and whose contexts are not draining,
is answered with GRANT ``restart``. During the drain the answer to the
restart is already coming, so such a VOQ_STATE is ignored. A GRANT without
``restart`` or ``restart_ack`` from a destination that is not synchronised
at the source is ignored.

Block disable. Clearing ``CTRL.enable`` makes every peer unsynchronised in
both directions at once, so ``TX_SYNC`` and ``RX_SYNC`` read 0 while the
block is disabled. The cells queued in the VOQs are kept. Every data cell,
VOQ_STATE and GRANT that has left its queue but has not started on a link is
discarded, whether or not the PCS takes words during the disable, and a
discarded data cell counts in ``TX_RESTART_DROP``. A cell has started once
its first word has been on offer on ``link_tx_valid_o``, and one whose first
word is first offered in the four cycles after the access cycle of the write
may still count as started before it. Because a word on
offer stays until it moves, a cell that had started when the enable fell is
finished, and while the PCS holds ``link_tx_ready_i`` low it can leave after
the enable is set again. That is at most one cell per link. It carries the
old epoch, and the peer drops it as it drops every cell and message of
another epoch. A discarded restart request or credit return that was already
counted in ``RESTART_SENT`` or ``CREDIT_RETURN`` stays counted. Each
destination's counters and edges are zeroed and the rest of each started
packet is marked for dropping, as in step 1. Setting ``CTRL.enable`` again
sends the VOQ_STATE ``restart`` of step 1 to every enabled peer, and
``RESTART_SENT`` counts it then, before any data cell or VOQ_STATE to that
peer.

Software rule. A peer that is disabled in ``PEER_MASK`` (or an adapter with
``CTRL.enable`` cleared) must stay disabled for at least ``GUARD_TIME``
cycles before it is enabled again. Disabling a peer discards its queued
cells at the source (``TX_RESTART_DROP``), discards every data cell,
VOQ_STATE and GRANT to it that has not started on a link, as a block disable
does, and flushes its contexts at the destination. Standing credit is
reserved only for enabled peers.

Restart messages by state
~~~~~~~~~~~~~~~~~~~~~~~~~

The two tables give every restart state and what each message does in it.
They are the tables of the restart model. Disabled means that the peer's
bit in ``PEER_MASK`` or ``CTRL.enable`` is clear.

.. list-table:: Source, per destination
   :header-rows: 1

   * - state
     - GRANT
     - GRANT ``restart``
     - GRANT ``restart_ack``
   * - hold-off
     - ignored
     - ignored
     - ignored
   * - restarting
     - ignored
     - ignored
     - own epoch: ignored. Other epoch: adopt, go synchronised
   * - disabled
     - ignored
     - ignored
     - ignored
   * - synchronised
     - own epoch and newer edge: taken. Otherwise ignored
     - inside the window: ignored. Otherwise restart
     - ignored (the model shows that only a repeat with the own epoch can
       arrive here)

.. list-table:: Destination, per source
   :header-rows: 1

   * - state
     - VOQ_STATE
     - VOQ_STATE ``restart``
     - data cell
   * - hold-off
     - ignored
     - ignored
     - dropped (``RX_RESTART_DROP``)
   * - disabled
     - ignored
     - ignored
     - dropped (``RX_RESTART_DROP``)
   * - unsynchronised
     - answered with GRANT ``restart``
     - flush, go to draining
     - dropped (``RX_RESTART_DROP``)
   * - draining
     - ignored
     - ignored, the answer is coming
     - dropped (``RX_RESTART_DROP``)
   * - synchronised
     - own epoch: taken and answered with GRANT. Other epoch: dropped
       (``STALE_VS``)
     - other epoch inside the window: answer again. Otherwise flush, go to
       draining
     - see `Reorder and delivery`_

Registers
---------

The APB4 port is 32 bits wide with a 12-bit byte address and zero wait
states. Outside reset ``pready_o`` is high in every cycle. A read returns
the value the register holds in the setup cycle, or in the first cycle after
reset for an access whose setup cycle fell in reset, so an event in the setup or
access cycle is not seen by it. A write takes effect at the end of its
access cycle and writes the byte lanes selected by ``pstrb_i``. ``pprot_i``
is ignored. ``pslverr_o`` is raised in the access cycle for an address that
is not in the map (this includes every address with bits 1:0 not zero and
the reserved counter indices) and for a write to a read-only register, and
such a write changes nothing. A read of an unmapped address returns 0. Field
bits not listed read 0 and ignore writes.

Configuration fields take effect at once, unless a row says otherwise.
Software changes ``NODE_ID``, ``LINK_ALLOC`` and the pools only while
``CTRL.enable`` is 0. Every link follows a ``LINK_ALLOC`` write in the next
cycle, whether it is down, in ``INIT`` or ``UP``. Its receive limit becomes
``LINK_ALLOC[c] + ret[c]`` (see `Link credit`_), and a link that is ``UP``
advertises the new limit in its next ``LINK_CREDIT``.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
     - reset, large [small]
   * - 0x000
     - ``ID``
     - RO
     - 31:0 ``0x4C464101``
     - 0x4C464101
   * - 0x004
     - ``BUILD``
     - RO
     - 3:0 ``BUILD_CODE``, 7:4 ``NUM_LINKS``, 15:8 ``NUM_NODES``, 23:16
       ``BEAT_BYTES``
     - 0x00204080 [0x00101041]
   * - 0x008
     - ``CTRL``
     - RW
     - 0 ``enable``
     - 0
   * - 0x00C
     - ``NODE_ID``
     - RW
     - ``NODE_W``-1:0 own node id
     - 0
   * - 0x010
     - ``PEER_MASK_LO``
     - RW
     - bit ``n`` enables peer ``n`` (0 to 31, [0 to 15])
     - 0
   * - 0x014
     - ``PEER_MASK_HI``
     - RW
     - bit ``n`` enables peer ``32 + n`` [reads 0]
     - 0
   * - 0x020 + 4c
     - ``RESERVE[c]``, c = 0..3
     - RW
     - 10:0 [8:0] slots reserved for class ``c``
     - 32 [8] for classes 0 to 2, 64 [16] for class 3
   * - 0x030 + 4c
     - ``ADMIT_SHIFT[c]``, c = 0..3
     - RW
     - 3:0 ``CLASS``, the factor ``k`` of the class limit, 11:8 ``VOQ``,
       the factor ``k`` of the limit of each VOQ of class ``c`` (see
       `Admission`_)
     - 0x0506 (factors 4 and 2)
   * - 0x040 + 4c
     - ``DWRR_QUANTUM[c]``, c = 0..2
     - RW
     - 15:0 bytes
     - 2048
   * - 0x04C
     - ``EGRESS_WEIGHT``
     - RW
     - 7:0 class 0, 15:8 class 1, 23:16 class 2, cells per turn
     - 0x00010101
   * - 0x050
     - ``RESYNC_PERIOD``
     - RW
     - 19:0 cycles
     - 4096
   * - 0x054
     - ``LOSS_TIMEOUT``
     - RW
     - 19:0 cycles
     - 2048
   * - 0x058
     - ``DRAIN_TIME``
     - RW
     - 19:0 cycles
     - 256
   * - 0x05C
     - ``GUARD_TIME``
     - RW
     - 19:0 cycles
     - 8192
   * - 0x060
     - ``IDLE_TIME``
     - RW
     - 19:0 cycles
     - 1024
   * - 0x064
     - ``OWNER_IDLE``
     - RW
     - 19:0 cycles
     - 0xFFFFF
   * - 0x068
     - ``PACER_RATE``
     - RW
     - 11:0 bytes per cycle x 16
     - 512 [256]
   * - 0x06C
     - ``SOURCE_CAP``
     - RW
     - 19:0 cycles between grants to one source, 0 no cap
     - 0
   * - 0x070
     - ``STANDING``
     - RW
     - 2:0 class 3 standing chunks per peer
     - 1
   * - 0x074
     - ``OWNER_RESERVE``
     - RW
     - 7:0 [5:0] chunks
     - 4 [2]
   * - 0x080 + 4c
     - ``CLASS_POOL[c]``, c = 0..3
     - RW
     - 7:0 [5:0] chunks
     - 16 [4]
   * - 0x090
     - ``LINK_ALLOC``
     - RW
     - 8c+7:8c class ``c`` granules
     - 0x20202020
   * - 0x094
     - ``LINK_SYNC_PERIOD``
     - RW
     - 19:0 cycles
     - 256
   * - 0x098
     - ``LINK_INIT_TIMEOUT``
     - RW
     - 19:0 cycles
     - 1024
   * - 0x0A0
     - ``INT_STATUS``
     - W1C
     - 0 ``DROP``, 1 ``LOSS``, 2 ``RESTART``, 3 ``LINK``, 4 ``PARK``
     - 0
   * - 0x0A4
     - ``INT_ENABLE``
     - RW
     - 4:0, one bit per cause
     - 0
   * - 0x0B0
     - ``PARK_CTRL``
     - RW
     - 0 ``auto``, automatic parking from the load average
     - 1
   * - 0x0B4
     - ``MIN_LINKS``
     - RW
     - 3:0 fewest active links left by automatic parking. A write below 2
       stores 2 and a write above ``NUM_LINKS`` stores ``NUM_LINKS``.
     - 2
   * - 0x0B8
     - ``PARK_LOAD``
     - RW
     - 7:0 park threshold ``P``, 1/256 of one link's words per cycle
     - 128
   * - 0x0BC
     - ``UNPARK_LOAD``
     - RW
     - 7:0 unpark threshold ``U``, same unit
     - 192
   * - 0x0C0
     - ``LOAD_SHIFT``
     - RW
     - 4:0 ``k``, the average runs over about ``2^k`` cycles. A write above
       20 stores 20.
     - 15
   * - 0x0C4
     - ``UNPARK_WAIT``
     - RW
     - 19:0 cycles
     - 2048
   * - 0x0C8
     - ``PARK_MASK``
     - RW
     - bit ``l`` parks link ``l`` (7:0 [3:0])
     - 0
   * - 0x0CC
     - ``PARK_STATUS``
     - RO
     - 7:0 parked, 15:8 usable, 23:16 park requested, one bit per link,
       and 27:24 ``T``
     - 0x08000000 [0x04000000] (follows the links)
   * - 0x0D0
     - ``LOAD_AVG``
     - RO
     - 11:0 ``A``
     - 0
   * - 0x100
     - ``LINK_STATUS``
     - RO
     - 7:0 ``link_up``, 15:8 ``UP`` (initialised), one bit per link
     - 0 (follows the links)
   * - 0x108, 0x10C
     - ``TX_SYNC_LO``, ``TX_SYNC_HI``
     - RO
     - one bit per peer: synchronised as a destination of our data
     - 0
   * - 0x110, 0x114
     - ``RX_SYNC_LO``, ``RX_SYNC_HI``
     - RO
     - one bit per peer: synchronised as a source of data to us
     - 0
   * - 0x200 + 4i
     - ``COUNTER[i]``, i = 0..59
     - RO, clear on write
     - 31:0 count
     - 0

Timer registers count clock cycles. A value of 0 in ``RESYNC_PERIOD``,
``LINK_SYNC_PERIOD`` or ``LINK_INIT_TIMEOUT`` is taken as 1.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at 0xFFFFFFFF. A write of any value to
a counter clears it and raises no ``pslverr``. Counter indices 29 to 31 are
reserved and not mapped. A counter adds the number of events in a cycle, so
two links failing a CRC in one cycle add 2.

.. list-table::
   :header-rows: 1

   * - index
     - name (``CNT_*``)
     - counts
     - interrupt
   * - 0
     - ``ADMIT_DROP``
     - packets refused at admission
     - ``DROP``
   * - 1
     - ``CEILING_ABORT``
     - admitted packets ended because a later cell found no slot
     - ``DROP``
   * - 2 to 6
     - ``BAD_KEEP``, ``SHORT_BEAT``, ``FIELD_CHANGE``, ``TOO_LONG``,
       ``BAD_DEST``
     - malformed packets, by cause
     - ``DROP``
   * - 7
     - ``TX_RESTART_DROP``
     - cells dropped at the source by a restart, a disabled peer or a block
       disable
     - ``DROP``
   * - 8
     - ``CREDIT_RETURN``
     - VOQ_STATEs sent with a returned range (``skip`` below ``sent``): each
       credit return and each of its repeats
     - none
   * - 9
     - ``RESTART_SENT``
     - VOQ_STATE with ``restart`` sent
     - none
   * - 10
     - ``HDR_FAIL``
     - headers failed or misrouted, all links, not counting candidates that
       start with a fill word
     - ``DROP``
   * - 11
     - ``CRC_FAIL``
     - cells failed CRC-32, all links, a cell cut by the far end's reset or
       link-down included
     - ``DROP``
   * - 12
     - ``HUNT_WORD``
     - words discarded while hunting, all links, not counting fill words
     - ``DROP``
   * - 13
     - ``OVERRUN``
     - cells discarded for lack of link buffer, all links
     - ``DROP``
   * - 14
     - ``LINK_INIT``
     - ``LINK_INIT`` cells received, all links
     - none
   * - 15 to 20
     - ``OUT_OF_WINDOW``, ``NO_CHUNK``, ``DUPLICATE``, ``EPOCH_DROP``,
       ``RX_RESTART_DROP``, ``LATE_DROP``
     - data cells dropped at the destination, by check
     - ``DROP``
   * - 21
     - ``LOST_CELL``
     - slots marked lost
     - ``LOSS``
   * - 22
     - ``CUT_SHORT``
     - egress packets ended with ``cut_short``
     - ``LOSS``
   * - 23
     - ``FLUSH_DROP``
     - cells discarded by a restart flush
     - ``DROP``
   * - 24
     - ``OWNER_IDLE``
     - owner idle timeouts (each also ends a packet cut short)
     - none
   * - 25
     - ``ORPHAN_DROP``
     - cells dropped after a loss or an owner idle timeout
     - ``DROP``
   * - 26
     - ``RESTART_DONE``
     - restarts finished at the destination
     - ``RESTART``
   * - 27
     - ``RESTART_REPEAT``
     - repeats answered inside the guard time
     - none
   * - 28
     - ``STALE_VS``
     - VOQ_STATE of another epoch dropped
     - none
   * - 32 + c
     - ``PKT_IN0`` + c
     - packets admitted in class ``c``
     - none
   * - 36 + c
     - ``CELL_IN0`` + c
     - cells queued in class ``c``
     - none
   * - 40 + c
     - ``CELL_OUT0`` + c
     - data cells of class ``c`` whose first word moved on a link
     - none
   * - 44 + c
     - ``PKT_DELIVERED0`` + c
     - packets delivered in class ``c`` (``tlast`` beats)
     - none
   * - 48 + c
     - ``CELL_DELIVERED0`` + c
     - cells released on egress in class ``c``
     - none
   * - 52
     - ``PARK_DONE``
     - parks finished (``PARK_ACK`` received), all links
     - none
   * - 53
     - ``UNPARK_DONE``
     - unparks finished (``UNPARK_ACK`` received), all links
     - none
   * - 54
     - ``PARK_RETRY``
     - ``PARK`` or ``UNPARK`` sent again after a time-out, all links
     - none
   * - 55
     - ``RESTART_CUT``
     - egress packets ended with ``cut_short`` by a restart flush or by the
       flush of a peer disabled in ``PEER_MASK`` (each also counts in
       ``CUT_SHORT``)
     - none
   * - 56 + c
     - ``PKT_OUT0`` + c
     - data cells of class ``c`` with ``last`` whose first word moved on a
       link
     - none

Interrupt
~~~~~~~~~

An event sets its cause bit in ``INT_STATUS`` in the cycle after it
happens, whatever ``INT_ENABLE`` holds. The ``LINK`` cause is set when any
link enters or leaves ``UP`` (a change in ``LINK_STATUS`` bits 15:8). The
``PARK`` cause is set when any link is parked or unparked (a change in
``PARK_STATUS`` bits 7:0), so software that only logs power changes need not
take link failures with them. The ``DROP`` cause is set by the counters
marked ``DROP`` in the table above. The fill of a link bring-up counts in
none of them unless it ends a cut cell, so a clean power-up raises no
``DROP``, and a peer reset raises it only for a cell that the reset cut.
Writing 1 to a bit clears it, and writing 0 leaves it. ``irq_o`` is high
while ``INT_STATUS & INT_ENABLE`` is not zero, and it is a level.

Concurrent events
-----------------

Where two requests meet on one address or resource in one cycle, the outcome
is as follows. "Either" means the order is free and the testbench must accept
both.

.. list-table::
   :header-rows: 1

   * - requests in the same cycle
     - outcome
   * - APB write to a counter, and an event on that counter
     - the write wins, the counter reads 0
   * - APB read of a counter, and an event on it
     - the read returns the value before the event
   * - W1C of an ``INT_STATUS`` bit, and a new event of that cause
     - the event wins, the bit stays set
   * - a cell arriving for a slot, and the loss sweep marking that slot lost
       (up to the cycle in which the slot would become filling)
     - the slot is lost, the cell is dropped (``LATE_DROP``)
   * - a slot already filling, and the sweep visiting its context
     - the slot stays filling and is not marked lost
   * - two cells for the same slot on the two receive streams
     - either is accepted, the other is dropped as ``DUPLICATE``
   * - a chunk freed, and a grant that could use it
     - the freed chunk is granted no earlier than the next cycle
   * - a GRANT and a VOQ_STATE with ``restart`` crossing on the fabric
     - the GRANT is ignored at the restarting source, and the destination
       restarts (see `Restart`_)
   * - a GRANT with an older edge than one already taken (a resync answer
       racing a new grant)
     - ignored
   * - a VOQ_STATE and a credit return of the same VOQ
     - the credit return is sent, and it carries the current demand
   * - the resync repeat of an empty VOQ, and an enqueue to that VOQ
     - either: the repeat carries the demand with or without the new cell, and
       a later VOQ_STATE carries the new demand
   * - a GRANT whose ``sent_edge`` equals ``N``, and a cell of that VOQ
       numbered in the same cycle
     - the VOQ stays unconfirmed, and the next resync visit reports it
   * - ``link_up_i`` falling during a cell on that link
     - the cell is abandoned in both directions
   * - a first beat, and a slot given back or a cell queued or dequeued
     - the decision sees the occupancy, ``F`` and ``over`` bits as
       `Admission`_ defines them for its cycle, which leave out events of
       the same cycle
   * - a write to ``RESERVE`` or ``ADMIT_SHIFT``, and traffic
     - a lowered reserve is in force from the next cycle, a raised one climbs
       as `Admission`_ describes. The dynamic limits use new factors from the
       second cycle after the access cycle. An ``over`` bit changes only at
       its next evaluation.
   * - ``CTRL.enable`` cleared while a packet is open at ingress
     - ``tready`` falls, and the packet continues on re-enable
   * - ``PEER_MASK`` bit cleared while cells for that peer are queued
     - the cells are discarded and counted in ``TX_RESTART_DROP``
   * - cells of two classes ready at an egress cell boundary
     - class 3 first, then weighted round robin among classes 0 to 2
   * - a class 3 cell ready while class 0 to 2 cells wait at egress
     - at most 11 lower beats (19 in the small build) leave first, then
       the class 3 cell, ahead of the other lower cells
   * - a class 3 cell and a class 0 to 2 cell ready for the next cell
       boundary of one link
     - the class 3 cell starts first, also when the lower cell was ready
       earlier
   * - GRANT, VOQ_STATE and class 3 data cells ready for the links
     - any goes first. Each waits for at most one cell of each of the other
       two kinds.

Software rules
--------------

The block relies on software for these rules, and does not check them. A
write that breaks a rule is stored and read back like any other, and the
traffic that uses the value may then behave in any way.

* The reserves add up to no more than ``IBUF_SLOTS``.
* ``sum(CLASS_POOL) + STANDING x (enabled peers) <= ROB_CHUNKS``, and
  ``OWNER_RESERVE`` is below every ``CLASS_POOL[c]`` of classes 0 to 2. The
  destination never grants beyond its free chunks in any case.
* ``STANDING x (enabled peers) <= ROB_CHUNKS - SPARE_CHUNKS - 1``. Above
  this the spare rule would find too few free chunks once every peer holds
  its standing credit, and no pool grant could be made.
* ``STANDING`` is written only while the block is disabled. A source learns
  it at its restart, so after a change from 1 to 0 on a running block the
  sources would keep their class 3 chunks as standing credit.
* Each ``LINK_ALLOC`` class is at least 17 granules (one full cell), and
  the four add up to no more than 128 granules (the 2 KB receive buffer).
* ``RESYNC_PERIOD`` is longer than the longest time a cell can spend in the
  fabric, ``GUARD_TIME`` is longer than ``RESYNC_PERIOD`` plus a fabric round
  trip, and ``LOSS_TIMEOUT`` is longer than a fabric round trip.
* A peer, or the whole block, stays disabled for at least its own
  ``GUARD_TIME`` cycles before it is enabled again. Adapters of one fabric
  may hold different values of ``GUARD_TIME``.
* ``LINK_INIT_TIMEOUT`` is longer than the link round trip plus 36 cycles.
  The round trip runs from the first word of a ``LINK_INIT`` on
  ``link_tx_data_o`` to the last word of its answer on ``link_rx_data_i``
  when the far end answers at once. The 36 cycles cover a far end that
  first sends its fill or the rest of a cell (up to 34 words) and its own
  ``LINK_INIT``. Below this a link may stay in ``INIT`` for good.
* ``PARK_LOAD`` is not above ``UNPARK_LOAD``. The gap between them is the
  hysteresis, and without it ``T`` can move at every change of ``A``.

Rules settled by the protocol models
------------------------------------

The protocol models (see the models page) found these cases. Each rule is
already stated above, and each case is also a test.

.. list-table::
   :header-rows: 1

   * - case
     - rule
   * - The destination resets while a source's restart repeat is still in
       flight. The repeat arrives after the reset and starts a restart with
       epoch 1, the epoch the source already runs in, so the source ignores
       the answer as a repeat and keeps a grant edge the destination never
       gave.
     - Hold-off after a destination reset, as after a source reset.
   * - The destination resets while the source runs in epoch 1 with cells in
       flight. After the hold-off the restart picks epoch 1 again, and a cell
       of the old flow that the VOQ_STATE ``restart`` overtook is taken into
       the new one.
     - The new epoch skips the epoch the VOQ_STATE ``restart`` reports.
   * - The first answer is lost, a repeat is answered, and the guard, timed
       from the first answer, runs out while a later repeat is still in
       flight. That repeat starts a second restart, and an old answer then
       moves the running source back to the first epoch, so a packet is
       spliced.
     - Every answer restarts the guard, and a synchronised source ignores
       every ``restart_ack``.
   * - The destination holds a longer ``GUARD_TIME`` than the source. The
       source resets, and after its own hold-off its VOQ_STATE ``restart``
       with epoch 0 reaches the destination inside the destination's guard.
       The destination answers it as a repeat with the old epoch and edge,
       and the new cells are spliced onto the old context. With the same
       settings a peer cleared in ``PEER_MASK`` for its own guard time and
       set again never synchronises.
     - The window is the smaller of the two guard times, carried in the
       restart messages.
   * - The source is cleared in ``PEER_MASK`` while a restart repeat from
       before its last adoption is still in flight. The destination answers
       the repeat after the disable, which starts its guard again, and the
       re-enabled source's restart with its current epoch arrives inside
       that guard. Each answer carries the source's own epoch and is
       ignored, and each repeat starts the guard again.
     - A VOQ_STATE ``restart`` with the destination's current epoch is
       always new.
   * - The sweep marks slot ``E`` lost in the cycle in which the header that
       was looked up in the cycle before marks the same slot filling.
     - The slot is lost and the cell is dropped (``LATE_DROP``). The accept
       stage sees the sweep's mark of the same cycle.
