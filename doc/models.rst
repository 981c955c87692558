Protocol models
===============

Three Murphi models check the protocols that the adapter depends on most
before their RTL is written. ``model/lfa_restart.m`` is the message protocol
between one source and one destination, with credit, credit return, restart,
epochs, the guard time and the hold-offs. ``model/lfa_rob_pipe.m`` is the reorder buffer
pipeline of ``lfa_rob``, cycle by cycle, where arrivals, release, the loss
sweep and chunk allocation meet on the same tables. ``model/lfa_park.m`` is
the link parking handshake between the adapter and the switch element at the
two ends of one link. All three are checked with rumur (``make model``).
Every rule they led to is written into the interface specification.

Restart model
-------------

The model has one source and one destination, each with its restart state
machine from the interface specification, and one flow between them. The
four classes are folded into one. Nothing is lost by that, because a restart
acts on all four classes of a flow pair together, the epoch belongs to the
pair, and the credit of each class works the same way. The folded class
takes its kind from ``STANDING``. With ``STANDING`` 1 it is class 3 with
standing credit: the answer grants the standing chunk, the destination
renews it while the flow holds none, and the source never returns credit.
With ``STANDING`` 0 it stands for classes 0 to 2 and for class 3 towards a
destination without standing credit: the answer grants nothing, every
chunk follows demand, and the source returns credit when it goes idle.

The source host offers two packets over a run, the first of ``FIRST_LEN``
cells and the second of two. The host either writes every cell before the
run starts (``HOST_AHEAD``), or writes one cell at a time, so the VOQ can
run empty between packets and inside the second packet. A chunk has two
slots in the model (four in the design), and the destination has ``BUF``
chunks. A chunk granted again starts with its slots empty, and the slot of
cell ``s`` is ``s`` modulo the slots of the buffer, so a late message that
the rules do not stop can reach the cell that reuses the slot.

The source keeps ``N``, ``G``, the demand, whether its sent edge is
confirmed, and the standing flag from the ``sent_edge`` of the answer it
adopted. It reports ``sent``, ``demand`` and ``skip`` in VOQ_STATE once
after each cell the host writes and once after its queue runs empty, which
stand for the triggers (a) to (c), and from the sweep while the queue holds
cells or the sent edge is unconfirmed. Each report may be sent at any time
after its cause, beside the one sweep report in flight. When the queue is
empty and ``N`` lies inside a granted chunk, a source without the standing
flag may return credit at any time, which covers every ``IDLE_TIME``. It
moves ``N`` to the chunk boundary and sends ``skip`` = old ``N``, and the
sweep repeats that range while ``N`` stays there, the queue is empty and no
GRANT has confirmed ``N``.

The destination keeps ``E``, ``G``, the demand edge and the sent edge. It
grants one chunk at a time while fewer than ``BUF`` chunks are held, to
renew standing credit or when the demand edge is above ``G``. The spare
rule may hold back the standing chunk of a restart, so the answer carries
any edge from 0 to ``STANDING``. A VOQ_STATE of the current epoch raises
both edges, marks the slots of its returned range that are still empty and
whose chunk is still held, and is answered with a GRANT that carries the
sent edge. Egress releases arrived cells in order and steps over returned
slots. Each direction of the fabric holds up to two messages as an
unordered set, so any message can overtake any other. A fault rule loses
or duplicates any message in flight. Either adapter can reset at any time,
and either can clear the other in ``PEER_MASK`` and set it again. A source
that is cleared keeps its epoch, and one that is reset has epoch 0. The two
adapters may hold different values of ``GUARD_TIME``.

Every message that a state receives is handled explicitly, following the
tables in the specification, and the model raises an error for the few that
the protocol says cannot occur: a GRANT at the destination, a data cell of
the current epoch beyond the grant edge or into a returned slot, and an
answer with a new epoch at a synchronised source.

Checks:

* In-order delivery with no splice. Each cell carries its packet and a
  first flag as observer tags. An observer on the egress side checks that
  a packet's second cell comes from the same packet as its first, that
  packets are delivered in order, and that none is delivered twice. A
  returned slot inside a packet is stepped over and leaves the packet open.
* Credit never above free space. While both ends are synchronised in the
  same epoch, the source's grant edge is at most the destination's, and the
  destination holds at most ``BUF`` chunks.
* No cell in a returned slot. A data cell of the current epoch that reaches
  a slot marked returned is an error.
* An idle flow holds only its standing credit. When both ends are
  synchronised in one epoch, the source's queue is empty and its sent edge
  is confirmed, the destination's ``G`` is at most ``N / 2 + STANDING``
  (``N`` on a chunk boundary for ``STANDING`` 0). With ``STANDING`` 0 the
  flow thus holds no chunk once its return is confirmed.
* No deadlock. Every reachable state has a rule enabled, and the only state
  allowed to do nothing is the quiescent one with both ends synchronised.
* Progress. From every state the flow pair can get back into step, and
  every cell offered can be delivered, stepped over or counted as lost.

How time is modelled
~~~~~~~~~~~~~~~~~~~~

The protocol uses four timers: the destination's window after an answer,
the source's window after an adoption, the hold-off of twice the guard
time, and the time a peer stays cleared in ``PEER_MASK``. The model has no
clock.
Instead, each timer may run out only once the condition that its length
guarantees holds, and every message carries observer flags that say which
events happened while it was in flight:

* The destination guard runs out once no message is in flight that was sent
  before its last answer or before the source adopted the epoch. This
  holds in the design when the guard time is longer than two fabric transit
  times, which the software rule (a resync period plus a round trip) gives.
* The source guard runs out once nothing sent before the adoption is in
  flight.
* A hold-off ends once nothing sent before the reset is in flight. For the
  source it also waits for any drain to finish.
* A peer cleared in ``PEER_MASK`` can be set again once nothing sent before
  the clear is in flight.

Both windows are the smaller of the two guard times, so each is no longer
than the guard time of the other adapter. The model therefore lets a hold-off
end, and a peer be set again, only once the other end's window that was
running at the reset or clear has run out. A window that an answer or an
adoption started after the clear has no such bound. With ``MIN_GUARD`` set
to 0 each end uses its own guard time, and ``LONGER_GUARD`` says which
adapter holds the longer one. The window of that adapter then has no upper
bound against the other's hold-off or clear.

A window that is longer than the gap between two restart repeats never runs
out while the source keeps repeating. The runs with ``REPEAT_IN_WINDOW`` set
to 1 model that case: the destination window cannot end while the source is
restarting. This turns a restart that is taken for a repeat again and again
into a state from which the pair never synchronises, which the progress
check finds. The other runs leave the window free to end, which covers
repeats that arrive after it.

A message sent while a flagged one is still in flight was sent soon after
the event too, so it inherits the flag. Each timer in the model is thus
allowed to run out whenever the real one could, and earlier than that. A
flag that no running guard reads is cleared, which merges states that differ
only in such flags. A destination guard that starts after an adoption sees
every message of that adoption flagged by its own answer as well, so this
changes no result.

The resync period is longer than a message lives in the fabric, so each end
has at most one of its own periodic messages (VOQ_STATE, GRANT ``restart``)
in flight. The reports of a new demand, of an emptied queue and of a
credit return are sent beside it. The destination may declare cell ``E``
lost at any time on the evidence of the specification (a later cell has
arrived, or the sent edge is above ``E``), which covers every choice of the
real sweep and timeout. A loss can thus also be declared for a returned
cell whose VOQ_STATE is still in flight or was lost, and the packet around
it is then cut as after any loss.

What the restart model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Sequence numbers do not wrap. Serial arithmetic and the 1,024-cell window
  are left to the reorder tests.
* The exact thresholds of the triggers (a) and (b). The model may report
  every new demand, and the sweep can send any other report.
* A change of ``STANDING`` while peers are synchronised. The source keeps
  the flag of the answer it adopted until the next restart.
* Several flow pairs, the pools, the pacer and the source cap.
* The link layer (link credit, ``LINK_SYNC``, link initialisation).
* The run has at most two packets, one cell queued at a time when the host
  writes during the run, one reset and one ``PEER_MASK`` clear per side, and
  a bounded number of message faults. The runs below divide these bounds
  between them.
* ``CTRL.enable``. Clearing it acts on the restart protocol as a clear of
  every peer in ``PEER_MASK``, except that the queued cells are kept.
* Guard times that are not legal under the software rules. Every rule of the
  model assumes that each window is longer than two fabric transit times.

Reorder pipeline model
----------------------

The model is one rule per clock cycle. Its nondeterministic inputs are the
receive stream (a cell header or none, and whether the cell being written
ends), a chunk allocation from egrant, whether the sweep's timeout has run out, and egress
ready. Two contexts share two physical chunks of two slots each, and each
context is granted two chunks over the run, so a chunk freed by one context
is granted to the other.

Its tables are those of ``lfa_rob``: the chunk table (valid, context, chunk
number), the slot table (empty, filling, arrived, lost, released, with the
context and sequence number of the cell in it as observer tags), the
expected-slot map, and per context the head-missing and ready flags. Per
context the model also keeps ``E``, the grant edge and the physical chunk of
each granted chunk number; the design has no such list and finds chunks
through the chunk table, so the list serves the checks. The stages and the
only bypasses are those the design states:

* Lookup (cycle ``t``) reads the window, the chunk table and the slot state.
* Accept (cycle ``t + 1``) marks the slot filling and sees the sweep's mark
  of the same cycle. The stream may still be writing the cell before, and
  the checked cell then waits behind it.
* The cell being written ends in any later cycle, which marks its slot
  arrived. A slot that becomes arrived while it is the expected slot sets
  ``ready``.
* The sweep visits one physical chunk per cycle, takes ``E`` from the
  chunk's expected slot, and may mark that slot lost when it is empty.
* Release picks a ready context in stage A and finds its head chunk and
  slot through the expected-slot map; stage B commits in the next cycle
  against the slot state of that cycle, moves the expected slot (to the next
  slot, to the next granted chunk, or to a chunk granted in that very cycle)
  and sets ``ready`` from the new slot. Nothing is picked while B is busy.
* A chunk is freed once ``E`` has left it and none of its slots is filling.
  egrant sees the free one cycle later. A grant to a context whose head
  chunk is missing puts the expected slot on the new chunk's slot 0.

Checks: no slot or chunk owned twice, a cell written only into a chunk its
context owns, release in order and only of the expected cell, no chunk freed
with an undelivered cell or with ``E`` in it (nothing lost without a counted
cause), no filling slot marked lost or freed, the sweep never at or past the
grant edge, the expected-slot map marking exactly ``E`` of every context
whose head chunk is granted, and ``ready`` set exactly when that slot has
settled, except while the context is being committed.

What the pipeline model leaves out: the second receive stream (two cells for
one slot in one cycle are settled by the rule that one wins), a third cell
behind the cell being written (the design queues up to two checked cells
and a header in lookup, the model one checked cell or one header), returned slots
from credit return, egress class arbitration and the owner idle timeout,
sequence wrap, and the evidence for the sweep (its timeout may run out in
any cycle).

Results
-------

``make model`` builds each run with rumur, compiles it with
``gcc -O2 -mcx16``, and fails on any error. Run times are wall-clock with
two verifier threads on a shared machine and change with its load. Every
restart run has one chunk of two slots at the destination. The runs with
``STANDING`` 1 have two packets of two cells that the host writes before
the run, and those with ``STANDING`` 0 have packets of one and two cells
that the host writes one cell at a time.

.. list-table::
   :header-rows: 1

   * - run
     - model and bounds
     - states
     - time
   * - ``restart_faults``
     - ``STANDING`` 1, no resets, 3 faults
     - 3,065,002
     - 106 s
   * - ``restart_src_reset``
     - ``STANDING`` 1, one source reset, 2 faults
     - 4,667,906
     - 208 s
   * - ``restart_dst_reset``
     - ``STANDING`` 1, one destination reset, 2 faults
     - 4,515,567
     - 114 s
   * - ``restart_both_resets``
     - ``STANDING`` 1, one reset each side, 1 fault
     - 4,909,396
     - 207 s
   * - ``restart_peer_mask``
     - ``STANDING`` 1, one ``PEER_MASK`` clear each side, no resets, 2
       faults
     - 17,818,238
     - 523 s
   * - ``restart_mask_window``
     - ``STANDING`` 1, one ``PEER_MASK`` clear each side, no resets, 2
       faults, with ``REPEAT_IN_WINDOW``
     - 15,570,199
     - 453 s
   * - ``restart_reset_window``
     - ``STANDING`` 1, one source reset and one source clear, 1 fault,
       with ``REPEAT_IN_WINDOW``
     - 6,454,787
     - 177 s
   * - ``return_faults``
     - ``STANDING`` 0, no resets, 2 faults
     - 4,657,396
     - 123 s
   * - ``return_src_reset``
     - ``STANDING`` 0, one source reset, no fault
     - 973,285
     - 25 s
   * - ``return_dst_reset``
     - ``STANDING`` 0, one destination reset, no fault
     - 920,990
     - 21 s
   * - ``return_peer_mask``
     - ``STANDING`` 0, one ``PEER_MASK`` clear each side, no resets, no
       fault
     - 3,912,445
     - 94 s
   * - ``rob_pipe``
     - reorder pipeline
     - 672,370
     - 70 s

The figures of the eight runs with faults raised to the earlier bounds come
from ``make model-one`` with the overrides of each run on a machine at load 5
to 10, two threads each. ``return_peer_mask`` with 1 fault passes as well
(6,369,492 states, 397 s on a heavily loaded machine) and is left out of
``make model`` for its time.

``make model-findings`` switches off, one at a time, each rule that a
finding below led to, and passes only if every such run fails.

Findings
--------

Destination reset and a stale repeat (``no_dst_hold_off``). A source
restarts, its first VOQ_STATE ``restart`` is lost, and the answer to the
second (epoch 1) is lost too. A third is answered with epoch 2 after the
guard, and a fourth is still in flight when the destination resets. The
source adopts epoch 2. The fourth repeat then reaches the reset destination,
which restarts the flow with epoch 1, and that answer reaches a source that
is already running. Whether the source ignores it (the ends stay in
different epochs, and every VOQ_STATE is dropped as stale) or adopts it, the
restart was started by a message older than the reset. Depending on the
search order of the two verifier threads, the run may instead report a
shorter form of the same case, in which a duplicate of the first VOQ_STATE
``restart`` reaches the reset destination, the new epoch equals the
source's, and the source keeps a grant edge of 1 against the destination's
0. Fix: a hold-off after a destination reset as well.

Epoch after a destination reset (``no_epoch_skip``). The source runs in
epoch 1 and has sent cell 0. The destination resets, and after its
hold-off asks for a restart. The source restarts and reports epoch 1, and
the destination (previous epoch 0 after reset) picks 1 again. Its answer
carries edge 0, because the spare rule may hold back the standing chunk.
Cell 0 of the old flow, overtaken by the VOQ_STATE, then arrives and is
taken into the new flow beyond its grant edge. With the standing chunk
granted, the same happens to an old cell beyond it. Fix: the new epoch
skips the epoch that the VOQ_STATE ``restart`` reports.

Guard timed from the first answer. This was found by an earlier version of
the restart model that counted time in ticks. The first answer is lost, a
repeat is answered, and the guard runs out (timed from the first answer)
while a third repeat is still in flight. That repeat starts a second
restart with epoch 2, which the source adopts. The repeated answer with
epoch 1 then reaches the running source, which adopts it because it is a
new epoch, and after the next epoch 2 answer it starts again from sequence
0 while the destination expects 1. The second packet's last cell follows the
first packet's first cell. Fix: every answer restarts the guard, and a
synchronised source ignores every ``restart_ack``. The current model builds
both in. It also raises an error if an answer with a new epoch ever reaches
a synchronised source, and none does.

Different guard times and a source reset (``no_min_guard``). The
destination holds the longer guard time and each end uses its own. The
source runs in epoch 2 and has sent the first cell of packet 0 when it
resets. Its hold-off ends while the destination's guard still runs, so its
VOQ_STATE ``restart`` with epoch 0 is answered as a repeat with epoch 2 and
the old edge. The source adopts epoch 2 and numbers from 0. Cell 0 of
packet 1 is dropped as out of window, and cell 1 of packet 1 is released as
the second cell of packet 0. The run keeps the rule that a restart with the
destination's epoch is new, which does not help here because a reset
source reports epoch 0. Fix: each window is the smaller of the two guard
times.

Different guard times and a ``PEER_MASK`` clear (``old_guard_peer_mask``).
With each end on its own guard time and neither later rule, the source is
cleared and set again after its own guard time, inside the destination's
guard. Its restart carries the epoch it holds, the destination answers it as
a repeat with that epoch, and the source ignores the answer as its own. The
repeats keep the destination's window open, so the pair never synchronises
and the progress check fails.

A repeat answered after a clear (``no_epoch_new``). With the smaller window
but without the epoch rule, the source adopts epoch 1 while one of its
repeats is still in flight, and is then cleared in ``PEER_MASK``. The repeat
reaches the destination after the clear and is answered, which starts the
window again, so the window can outlast the clear. The re-enabled source
asks with epoch 1, which is answered as a repeat and ignored, and the pair
never synchronises. Fix: a VOQ_STATE ``restart`` with the destination's
current epoch is always new, because a repeat carries the epoch from before
the answer.

Return without moving ``N`` (``no_return_move``). With ``STANDING`` 0 the
source is granted chunk 0, sends packet 0 (one cell, number 0) and goes
idle. It returns ``[1, 2)`` but keeps ``N`` at 1. The host writes the first
cell of packet 1, which is numbered 1. The return overtakes it and marks
slot 1, and the cell then lands in a returned slot. The source must move
``N`` to the chunk boundary with the return, as the specification says.

A late return in a reused chunk (``no_return_held``). With ``STANDING`` 0
and one chunk of buffer, the source sends cell 0 (packet 0) and returns
``[1, 2)``, which moves ``N`` to 2. The host writes packet 1, and the report
of its demand overtakes the return. With sent edge 2 as evidence the
destination marks cell 1 lost, ``E`` reaches 2, chunk 0 is no longer held,
and chunk 1 is granted into the same buffer space. Cells 2 and 3 are sent.
The return arrives only now, and a destination that marks every empty slot
of the range marks the slot of cell 3, which then lands in a returned slot.
A repeated return behaves the same way. The rule that a returned range
marks only slots that are still empty and whose chunk is still held
(Interface specification, Destination side) prevents this.

Sweep and accept in one cycle (``no_lost_bypass``). A header for cell 0 of a
context is looked up in cycle ``t`` and finds its slot empty. In cycle
``t + 1`` the sweep marks that slot lost while the accept stage marks it
filling, so the cell would be written into a slot that ``E`` steps over and
whose chunk can be freed and granted again. Fix: the accept stage sees the
sweep's mark of the same cycle and drops the cell.

Grant in the cycle of the commit (``no_next_bypass``). A context's head
chunk holds ``E`` in its last slot and the next chunk is not granted yet. In
the cycle the commit releases that cell and finds no next chunk, egrant
grants it. The commit sets head missing while the grant still reads it clear,
so neither puts the expected slot on the new chunk, and the context never
becomes ready again. Fix: the commit takes a grant to its context in the same
cycle as the next chunk.

Released slots. The pipeline model keeps a released slot taken until its
chunk is freed. Clearing it to empty at release makes no difference, since
the lookup also checks the window, so either choice is safe in the RTL.

Link parking model
------------------

The park model has the adapter end and the switch end of one link, each with
the link state of the interface specification (``INIT`` and ``UP``,
``LINK_INIT`` numbers and their echo, link credit with ``LINK_CREDIT`` and
``LINK_SYNC``) and a receive buffer of one cell. The adapter also has the
park states of ``lfa_ltx`` (active, draining, waiting for ``PARK_ACK``,
parked, waiting for ``UNPARK_ACK``) and learns the allocation from the first
``LINK_CREDIT`` after a clear. The switch end parks on ``PARK``, unparks on
``UNPARK`` and answers each at once, behind the cells it has already
started. One class stands for all four, because the drain waits on each
class alone and the park cells carry no class.

Each direction is an ordered channel of up to ``CAP`` cells, as a link
delivers. A fault rule loses any cell, or duplicates a link-local cell right
behind its original. A duplicate stands for a repeat sent by a timer that
ran out early. Data cells are never duplicated, because link credit does not
allow for it and a link never does it, and ``LINK_INIT`` cells only when
``DUP_INIT`` is set. Link-up loss empties both channels and puts both ends
into ``INIT``. The park request may change at any time, up to ``MAX_REQ``
times per run. Every timer may run out at any time, so repeats of ``PARK``,
``UNPARK``, ``LINK_INIT``, ``LINK_CREDIT`` and ``LINK_SYNC`` can be sent at
any point, which covers every setting of ``LINK_INIT_TIMEOUT`` and
``LINK_SYNC_PERIOD``.

Checks:

* No data cell after parking. The switch raises an error if a data cell
  reaches it while it is parked, and the adapter if a data cell reaches it
  between ``PARK_ACK`` and sending ``UNPARK``.
* Credit back before ``PARK``. When the adapter sends ``PARK`` no data cell
  of its own is in flight and the switch holds none of its cells.
* Answers that a state does not expect are errors: a ``PARK_ACK`` while
  active or draining, an ``UNPARK_ACK`` while parked, a park answer at the
  switch, and a receive buffer overrun at either end.
* The adapter's credit balance never exceeds the allocation it saw.
* The link ends as asked. From every reachable state the model can reach one
  where both ends are ``UP`` and either both are parked (request high) or
  both are unparked (request low). Once the request stops changing this is
  the outcome the park controller waits for.

What the park model leaves out:

* The four classes, the drain of the commit queue and the cell in the
  sequencer. The RTL waits for those locally before the credit check.
* More than one or two data cells each way, and packet contents. Delivery
  and order of data across a park are left to ``tb_lfa_link``.
* Header and CRC errors. A cell that fails its checks is the same as a lost
  one here.
* A reset of either end with link-up held high. The far end's ``LINK_INIT``
  on a parked link is covered by ``tb_lfa_link``.
* Duplicated ``LINK_INIT`` and ``LINK_INIT_ACK`` in the runs of
  ``make model``. With ``DUP_INIT`` set, a duplicated ``LINK_INIT`` that
  reaches an end after the other end went ``UP`` clears it a second time, a
  protocol property of link initialisation that parking does not change.
* The runs start with the link initialised. ``park_link_down`` takes it
  through initialisation again after the link-up loss.

.. list-table::
   :header-rows: 1

   * - run
     - bounds
     - states
     - time
   * - ``park_faults``
     - 3 cells in flight per direction, 3 faults, 2 adapter and 1 switch
       data cells, 3 request changes, no link-up loss
     - 974,827
     - 13 s
   * - ``park_link_down``
     - 2 cells in flight per direction, one link-up loss and no other fault,
       1 adapter data cell, 2 request changes
     - 2,535,659
     - 18 s

The times were taken with two verifier threads in the same ``make model``
run as the table above.

Findings of the park model
~~~~~~~~~~~~~~~~~~~~~~~~~~

Lost ``UNPARK_ACK`` (``no_rx_unpark_wait``). The adapter parks the link and
then sends ``UNPARK``. The switch unparks and answers, the answer is lost,
and the switch sends a data cell, which reaches the adapter while it still
waits for ``UNPARK_ACK``. An adapter that treated every cell before
``UNPARK_ACK`` as a protocol error would drop good cells. Rule: once
``UNPARK`` has been sent the adapter receives normally, and only between
``PARK_ACK`` and sending ``UNPARK`` does no cell arrive. The lost
``UNPARK_ACK`` phase of ``tb_lfa_link`` covers it.

Change of mind without waiting (``no_wait_answer``). The adapter's
``PARK`` is lost and it sends it again. The request is withdrawn and the
adapter sends ``UNPARK`` at once, then the request returns and it sends a
third ``PARK`` before ``UNPARK_ACK``. The switch answers the repeated
``PARK``, and that answer reaches the adapter while it waits for the answer
to the third one, so it is taken as that. The adapter counts the link
parked, while the switch is unparked by the ``UNPARK`` behind and answers
with an ``UNPARK_ACK`` that the parked adapter does not expect. From there
the switch may send data into a link that the adapter counts as parked.
Rule: a change of mind waits for the answer in flight, so an answer always
belongs to the current wait. ``tb_lfa_link`` runs the same sequence with a
lost ``PARK`` and a lost ``UNPARK_ACK`` and checks that both ends end parked.
