-- Lydd-FA restart protocol: one source, one destination, classes folded into one

const
  -- The host offers two packets over a run, the first of FIRST_LEN cells
  -- and the second of two.
  FIRST_LEN: 2;
  CELLS: FIRST_LEN + 2;
  CHUNK: 2;           -- cell slots per chunk
  SEQ_MAX: 2 * CELLS; -- every cell and every return can cost a slot
  BUF: 1;             -- destination chunks
  HOST_QUEUE: 1;      -- cells the host writes ahead of the source
  HOST_AHEAD: 1;      -- every cell is written before the run starts
  STANDING: 1;        -- class 3 standing chunks, 0 lets the source return credit
  CAP_SD: 2;          -- messages in flight, source to destination
  CAP_DS: 2;
  MAX_SRC_RESETS: 1;
  MAX_DST_RESETS: 1;
  MAX_SRC_OFFS: 0;    -- times the source clears the destination in PEER_MASK
  MAX_DST_OFFS: 0;    -- times the destination clears the source in PEER_MASK
  MAX_FAULTS: 1;      -- message losses and duplications in one run

  -- Which adapter holds the longer GUARD_TIME: 0 neither, 1 the destination,
  -- 2 the source. It matters only without MIN_GUARD.
  LONGER_GUARD: 1;
  -- The destination window outlasts the gap between restart repeats, so it
  -- cannot run out while the source is restarting.
  REPEAT_IN_WINDOW: 0;

  -- Set to 0 to see the traces that led to these rules
  DST_HOLD_OFF: 1;    -- destination ignores restart messages after its reset
  EPOCH_SKIP: 1;      -- new epoch skips the one the source reports
  MIN_GUARD: 1;       -- each window is the smaller of the two guard times
  EPOCH_NEW: 1;       -- a restart with the destination's epoch is new
  RETURN_HELD: 1;     -- a returned range marks only empty slots of held chunks
  RETURN_MOVE: 1;     -- a credit return moves N to the chunk boundary

type
  epoch_t: 0..3;
  seq_t: 0..SEQ_MAX;
  chunk_t: 0..SEQ_MAX / CHUNK;
  cell_t: 0..CELLS;
  pid_t: 0..1;
  kind_t: enum {DATA, VS, GRANT};

  -- Fields a kind does not use stay undefined so equal messages compare equal.
  -- The stale flags are observer state that stands for elapsed time.
  msg_t: record
    kind: kind_t;
    epoch: epoch_t;
    seq: seq_t;          -- DATA sequence, VS sent, GRANT sent_edge
    edge: chunk_t;       -- GRANT grant edge
    demand: seq_t;       -- VS only
    skip: seq_t;         -- VS only, start of the returned range
    pid: pid_t;          -- DATA only, observer tag of the packet
    first: boolean;      -- DATA only
    restart: boolean;
    ack: boolean;
    stale_src: boolean;      -- in flight at a source reset
    stale_dst: boolean;      -- in flight at a destination reset
    stale_adopt: boolean;    -- in flight when the source adopted an epoch
    stale_answer: boolean;   -- in flight when the destination answered
  end;

  sd_idx_t: scalarset(CAP_SD);
  ds_idx_t: scalarset(CAP_DS);

  src_state_t: enum {S_HOLD, S_OFF, S_RESTART, S_SYNC};
  dst_state_t: enum {D_HOLD, D_OFF, D_UNSYNC, D_FLUSH, D_SYNC};
  slot_state_t: enum {EMPTY, ARRIVED, RETURNED};
  slot_t: record
    state: slot_state_t;
    pid: pid_t;
    first: boolean;
  end;

var
  sd: array [sd_idx_t] of msg_t;
  ds: array [ds_idx_t] of msg_t;
  faults: 0..MAX_FAULTS;

  -- source host: cells written and cells taken from the VOQ
  host_written: cell_t;
  src_taken: cell_t;

  -- source
  src_state: src_state_t;
  src_epoch: epoch_t;
  src_guard: boolean;
  src_next: seq_t;
  src_grant: chunk_t;
  src_confirmed: boolean;
  src_reported: boolean;   -- N and the demand have been reported
  src_skip: seq_t;         -- old N of an unconfirmed return, while N stays
  src_standing: boolean;   -- from the adopted answer
  src_resets: 0..MAX_SRC_RESETS;
  src_offs: 0..MAX_SRC_OFFS;

  -- destination
  dst_state: dst_state_t;
  dst_epoch: epoch_t;
  dst_asked: epoch_t;
  dst_asked_stale: boolean;
  dst_guard: boolean;
  dst_expect: seq_t;
  dst_grant: chunk_t;
  dst_demand: seq_t;
  dst_sent: seq_t;
  dst_slot: array [0..BUF * CHUNK - 1] of slot_t;
  dst_resets: 0..MAX_DST_RESETS;
  dst_offs: 0..MAX_DST_OFFS;

  -- observers of the two disables: a guard that was running when the peer
  -- was cleared in PEER_MASK and has not been restarted since
  off_dst_guard: boolean;
  off_src_guard: boolean;

  -- observer of the egress port
  obs_open: pid_t;
  obs_last: pid_t;
  obs_orphan: boolean;

-- Channels

function sd_room(): boolean;
begin
  return exists i: sd_idx_t do isundefined(sd[i].kind) endexists;
end;

function ds_room(): boolean;
begin
  return exists i: ds_idx_t do isundefined(ds[i].kind) endexists;
end;

-- A resync period is longer than a message lives in the fabric, so an end
-- has at most one of its own periodic messages in flight.
function sd_has_vs(): boolean;
begin
  return exists i: sd_idx_t do !isundefined(sd[i].kind) & sd[i].kind = VS endexists;
end;

function ds_has_restart(): boolean;
begin
  return exists i: ds_idx_t do !isundefined(ds[i].kind) & ds[i].restart endexists;
end;

-- With the smaller of the two guard times as its window, each end's window is
-- no longer than the other end's hold-off or disable time.
function dst_window_bounded(): boolean;
begin
  return MIN_GUARD = 1 | LONGER_GUARD != 1;
end;

function src_window_bounded(): boolean;
begin
  return MIN_GUARD = 1 | LONGER_GUARD != 2;
end;

-- A message sent while a stale one is still in flight was sent soon after
-- the reset too, so it is stale as well.
function stale_in_flight_src(): boolean;
begin
  return (exists i: sd_idx_t do !isundefined(sd[i].kind) & sd[i].stale_src endexists)
       | (exists i: ds_idx_t do !isundefined(ds[i].kind) & ds[i].stale_src endexists);
end;

function stale_in_flight_dst(): boolean;
begin
  return (exists i: sd_idx_t do !isundefined(sd[i].kind) & sd[i].stale_dst endexists)
       | (exists i: ds_idx_t do !isundefined(ds[i].kind) & ds[i].stale_dst endexists);
end;

function stale_in_flight_adopt(): boolean;
begin
  return (exists i: sd_idx_t do !isundefined(sd[i].kind) & sd[i].stale_adopt endexists)
       | (exists i: ds_idx_t do !isundefined(ds[i].kind) & ds[i].stale_adopt endexists);
end;

function stale_in_flight_answer(): boolean;
begin
  return (exists i: sd_idx_t do !isundefined(sd[i].kind) & sd[i].stale_answer endexists)
       | (exists i: ds_idx_t do !isundefined(ds[i].kind) & ds[i].stale_answer endexists);
end;

procedure mark_all_adopt();
begin
  for i: sd_idx_t do
    if !isundefined(sd[i].kind) then sd[i].stale_adopt := true; end;
  end;
  for i: ds_idx_t do
    if !isundefined(ds[i].kind) then ds[i].stale_adopt := true; end;
  end;
end;

procedure mark_all_answer();
begin
  for i: sd_idx_t do
    if !isundefined(sd[i].kind) then sd[i].stale_answer := true; end;
  end;
  for i: ds_idx_t do
    if !isundefined(ds[i].kind) then ds[i].stale_answer := true; end;
  end;
end;

procedure mark_all_stale_src();
begin
  for i: sd_idx_t do
    if !isundefined(sd[i].kind) then sd[i].stale_src := true; end;
  end;
  for i: ds_idx_t do
    if !isundefined(ds[i].kind) then ds[i].stale_src := true; end;
  end;
end;

procedure mark_all_stale_dst();
begin
  for i: sd_idx_t do
    if !isundefined(sd[i].kind) then sd[i].stale_dst := true; end;
  end;
  for i: ds_idx_t do
    if !isundefined(ds[i].kind) then ds[i].stale_dst := true; end;
  end;
end;

-- A flag that no running guard reads is cleared, so states that differ
-- only in such flags are one. Every guard marks what is in flight when it
-- starts. A destination guard that starts after an adoption sees every
-- message flagged by that adoption flagged by its own answer as well.
procedure forget_flags();
begin
  for i: sd_idx_t do
    if !isundefined(sd[i].kind) then
      if !dst_guard then
        sd[i].stale_answer := false;
        if !src_guard then sd[i].stale_adopt := false; end;
      end;
    end;
  end;
  for i: ds_idx_t do
    if !isundefined(ds[i].kind) then
      if !dst_guard then
        ds[i].stale_answer := false;
        if !src_guard then ds[i].stale_adopt := false; end;
      end;
    end;
  end;
end;

procedure sd_put(m: msg_t);
begin
  for i: sd_idx_t do
    if isundefined(sd[i].kind) then
      sd[i] := m;
      sd[i].stale_src := m.stale_src | stale_in_flight_src();
      sd[i].stale_dst := m.stale_dst | stale_in_flight_dst();
      sd[i].stale_adopt := m.stale_adopt | stale_in_flight_adopt();
      sd[i].stale_answer := m.stale_answer | stale_in_flight_answer();
      return;
    end;
  end;
  error "source channel full";
end;

procedure ds_put(m: msg_t);
begin
  for i: ds_idx_t do
    if isundefined(ds[i].kind) then
      ds[i] := m;
      ds[i].stale_src := m.stale_src | stale_in_flight_src();
      ds[i].stale_dst := m.stale_dst | stale_in_flight_dst();
      ds[i].stale_adopt := m.stale_adopt | stale_in_flight_adopt();
      ds[i].stale_answer := m.stale_answer | stale_in_flight_answer();
      return;
    end;
  end;
  error "destination channel full";
end;

-- Message builders

procedure new_msg(var m: msg_t; kind: kind_t);
begin
  undefine m;
  m.kind := kind;
  m.stale_src := false;
  m.stale_dst := false;
  m.stale_adopt := false;
  m.stale_answer := false;
end;

procedure send_data(epoch: epoch_t; seq: seq_t; pid: pid_t; first: boolean);
var m: msg_t;
begin
  new_msg(m, DATA);
  m.epoch := epoch;
  m.seq := seq;
  m.pid := pid;
  m.first := first;
  sd_put(m);
end;

-- The restart message carries GUARD_TIME in its edges, which the model
-- leaves undefined.
procedure send_vs_restart(epoch: epoch_t);
var m: msg_t;
begin
  new_msg(m, VS);
  m.epoch := epoch;
  m.restart := true;
  sd_put(m);
end;

procedure send_vs(epoch: epoch_t; sent: seq_t; demand: seq_t; skip: seq_t);
var m: msg_t;
begin
  new_msg(m, VS);
  m.epoch := epoch;
  m.seq := sent;
  m.demand := demand;
  m.skip := skip;
  m.restart := false;
  sd_put(m);
end;

-- An answer carries STANDING in sent_edge, any other GRANT the sent edge
procedure send_grant(epoch: epoch_t; edge: chunk_t; sent_edge: seq_t; ack: boolean;
                     stale_src: boolean);
var m: msg_t;
begin
  new_msg(m, GRANT);
  m.epoch := epoch;
  m.edge := edge;
  m.seq := sent_edge;
  m.restart := false;
  m.ack := ack;
  m.stale_src := stale_src;
  if ack then
    mark_all_answer();
    m.stale_answer := true;
    off_dst_guard := false;
  end;
  ds_put(m);
end;

procedure send_grant_restart(stale_src: boolean);
var m: msg_t;
begin
  new_msg(m, GRANT);
  m.restart := true;
  m.ack := false;
  m.stale_src := stale_src;
  ds_put(m);
end;

-- Source actions

function host_queued(): cell_t;
begin
  return host_written - src_taken;
end;

-- The rest of a started packet is dropped at dequeue. A cell the host has
-- not written yet is counted as written, which drops it at once.
procedure src_zero();
begin
  src_next := 0;
  src_grant := 0;
  src_confirmed := true;
  src_reported := true;
  undefine src_skip;
  undefine src_standing;
  if src_taken != 0 & src_taken != FIRST_LEN & src_taken != CELLS then
    src_taken := src_taken + 1;
    if host_written < src_taken then
      host_written := src_taken;
    end;
  end;
end;

procedure src_begin_restart();
begin
  src_zero();
  src_state := S_RESTART;
  src_guard := false;
  forget_flags();
end;

procedure src_adopt(epoch: epoch_t; edge: chunk_t; standing: seq_t);
begin
  src_zero();
  src_epoch := epoch;
  src_grant := edge;
  src_standing := standing > 0;
  src_guard := true;
  off_src_guard := false;
  src_state := S_SYNC;
  mark_all_adopt();
end;

-- Destination actions

procedure dst_clear_slot(k: seq_t);
begin
  dst_slot[k % (BUF * CHUNK)].state := EMPTY;
  undefine dst_slot[k % (BUF * CHUNK)].pid;
  undefine dst_slot[k % (BUF * CHUNK)].first;
end;

procedure dst_clear_slots();
begin
  for k: 0..BUF * CHUNK - 1 do
    dst_clear_slot(k);
  end;
end;

procedure dst_zero();
begin
  dst_clear_slots();
  dst_expect := 0;
  dst_grant := 0;
  dst_demand := 0;
  dst_sent := 0;
end;

-- A chunk is held from E's chunk up to the grant edge
function dst_held(): chunk_t;
begin
  return dst_grant - dst_expect / CHUNK;
end;

-- A repeated return reaches slots only while they are still empty and
-- their chunk is still held, so it cannot touch a chunk granted again.
procedure dst_mark_returned(skip: seq_t; sent: seq_t);
begin
  for k: seq_t do
    if skip <= k & k < sent & dst_slot[k % (BUF * CHUNK)].state = EMPTY
       & (RETURN_HELD = 0 | (dst_expect <= k & k / CHUNK < dst_grant)) then
      dst_slot[k % (BUF * CHUNK)].state := RETURNED;
    end;
  end;
end;

procedure obs_cut();
begin
  -- the open packet ends cut short
  undefine obs_open;
  obs_orphan := false;
end;

procedure dst_flush(asked: epoch_t; stale: boolean);
begin
  dst_asked_stale := stale;
  obs_cut();
  dst_zero();
  dst_asked := asked;
  dst_guard := false;
  forget_flags();
  dst_state := D_FLUSH;
end;

startstate
begin
  undefine sd;
  undefine ds;
  faults := 0;

  if HOST_AHEAD = 1 then
    host_written := CELLS;
  else
    host_written := 0;
  end;
  src_taken := 0;
  src_state := S_HOLD;
  src_epoch := 0;
  src_guard := false;
  src_zero();
  src_resets := 0;
  src_offs := 0;

  if DST_HOLD_OFF = 1 then
    dst_state := D_HOLD;
  else
    dst_state := D_UNSYNC;
  end;
  dst_epoch := 0;
  undefine dst_asked;
  undefine dst_asked_stale;
  dst_guard := false;
  dst_zero();
  dst_resets := 0;
  dst_offs := 0;
  off_dst_guard := false;
  off_src_guard := false;

  undefine obs_open;
  undefine obs_last;
  obs_orphan := false;
end;

-- Fabric faults

ruleset i: sd_idx_t do
  rule "lose source message"
    !isundefined(sd[i].kind) & faults < MAX_FAULTS
  ==>
  begin
    faults := faults + 1;
    undefine sd[i];
  end;

  rule "duplicate source message"
    !isundefined(sd[i].kind) & sd_room() & faults < MAX_FAULTS
  ==>
  begin
    faults := faults + 1;
    sd_put(sd[i]);
  end;
end;

ruleset i: ds_idx_t do
  rule "lose destination message"
    !isundefined(ds[i].kind) & faults < MAX_FAULTS
  ==>
  begin
    faults := faults + 1;
    undefine ds[i];
  end;

  rule "duplicate destination message"
    !isundefined(ds[i].kind) & ds_room() & faults < MAX_FAULTS
  ==>
  begin
    faults := faults + 1;
    ds_put(ds[i]);
  end;
end;

-- Adapter resets

rule "source reset"
  src_resets < MAX_SRC_RESETS
==>
begin
  src_resets := src_resets + 1;
  src_zero();
  src_state := S_HOLD;
  src_epoch := 0;
  src_guard := false;
  forget_flags();
  off_src_guard := false;
  mark_all_stale_src();
end;

rule "destination reset"
  dst_resets < MAX_DST_RESETS
==>
begin
  dst_resets := dst_resets + 1;
  obs_cut();
  dst_zero();
  if DST_HOLD_OFF = 1 then
    dst_state := D_HOLD;
  else
    dst_state := D_UNSYNC;
  end;
  dst_epoch := 0;
  undefine dst_asked;
  undefine dst_asked_stale;
  dst_guard := false;
  forget_flags();
  off_dst_guard := false;
  mark_all_stale_dst();
end;

-- Peers cleared in PEER_MASK. The source drops the rest of its started
-- packets and keeps its epoch, and the destination flushes the contexts.

rule "source clears peer"
  src_offs < MAX_SRC_OFFS & (src_state = S_RESTART | src_state = S_SYNC)
==>
begin
  src_offs := src_offs + 1;
  src_zero();
  src_state := S_OFF;
  src_guard := false;
  forget_flags();
  off_src_guard := false;
  off_dst_guard := dst_guard;
  mark_all_stale_src();
end;

rule "destination clears peer"
  dst_offs < MAX_DST_OFFS & dst_state != D_HOLD & dst_state != D_OFF
==>
begin
  dst_offs := dst_offs + 1;
  obs_cut();
  dst_zero();
  dst_state := D_OFF;
  undefine dst_asked;
  undefine dst_asked_stale;
  dst_guard := false;
  forget_flags();
  off_dst_guard := false;
  off_src_guard := src_guard;
  mark_all_stale_dst();
end;

-- Timers. Each timer is replaced by the condition that its length
-- guarantees, so every expiry the real timer allows is also allowed here.

-- Hold-off of twice the guard time: everything sent before the reset and
-- every answer to it is gone, and a destination window no longer than the
-- source's guard time has run out.
rule "source hold-off ends"
  src_state = S_HOLD & !stale_in_flight_src() & dst_state != D_FLUSH
  & !(dst_guard & dst_window_bounded())
==>
begin
  src_begin_restart();
end;

-- A peer stays cleared in PEER_MASK for at least the guard time of the
-- adapter that clears it.
rule "source sets peer again"
  src_state = S_OFF & !stale_in_flight_src() & !(off_dst_guard & dst_window_bounded())
==>
begin
  src_begin_restart();
end;

rule "destination sets peer again"
  dst_state = D_OFF & !stale_in_flight_dst() & !(off_src_guard & src_window_bounded())
==>
begin
  dst_state := D_UNSYNC;
end;

-- Guards: everything sent before the event that started the guard is gone.
rule "source guard ends"
  src_guard & !stale_in_flight_adopt()
==>
begin
  src_guard := false;
  forget_flags();
  off_src_guard := false;
end;

-- The destination guard restarts with every answer, first or repeated.
rule "destination guard ends"
  dst_guard & !stale_in_flight_answer() & !stale_in_flight_adopt()
  & !(REPEAT_IN_WINDOW = 1 & src_state = S_RESTART)
==>
begin
  dst_guard := false;
  forget_flags();
  off_dst_guard := false;
end;

rule "destination hold-off ends"
  dst_state = D_HOLD & !stale_in_flight_dst() & !(src_guard & src_window_bounded())
==>
begin
  dst_state := D_UNSYNC;
end;

-- Source host: one cell at a time, so the VOQ can run empty inside a packet

rule "host writes cell"
  host_written < CELLS & host_queued() < HOST_QUEUE
==>
begin
  host_written := host_written + 1;
  src_reported := false;
  undefine src_skip;
end;

-- Source rules

rule "source sends restart"
  src_state = S_RESTART & !sd_has_vs() & sd_room()
==>
begin
  send_vs_restart(src_epoch);
end;

rule "source sends cell"
  src_state = S_SYNC & src_next < src_grant * CHUNK & host_queued() > 0 & sd_room()
==>
begin
  if src_taken < FIRST_LEN then
    send_data(src_epoch, src_next, 0, src_taken = 0);
  else
    send_data(src_epoch, src_next, 1, src_taken = FIRST_LEN);
  end;
  src_taken := src_taken + 1;
  src_next := src_next + 1;
  src_confirmed := false;
  src_reported := host_queued() > 0;
  undefine src_skip;
end;

-- The reports of a new demand and of an emptied queue may be sent at any
-- time after the change, and the sweep reports while the VOQ holds cells or
-- its sent edge is unconfirmed. The sweep has at most one VOQ_STATE in
-- flight.
rule "source reports"
  src_state = S_SYNC & (host_queued() > 0 | !src_confirmed)
  & (!src_reported | !sd_has_vs()) & sd_room()
==>
begin
  src_reported := true;
  if isundefined(src_skip) then
    send_vs(src_epoch, src_next, src_next + host_queued(), src_next);
  else
    send_vs(src_epoch, src_next, src_next, src_skip);
  end;
end;

-- Credit return: the VOQ has been empty for IDLE_TIME and N lies inside a
-- granted chunk. Class 3 returns only to a destination without standing
-- credit.
rule "source returns credit"
  src_state = S_SYNC & !src_standing & host_queued() = 0
  & src_next % CHUNK != 0 & src_next < src_grant * CHUNK & sd_room()
==>
var edge: seq_t;
begin
  edge := src_next + CHUNK - src_next % CHUNK;
  send_vs(src_epoch, edge, edge, src_next);
  src_reported := true;
  if RETURN_MOVE = 1 then
    src_skip := src_next;
    src_next := edge;
    src_confirmed := false;
  end;
end;

ruleset i: ds_idx_t do
  rule "source receives"
    !isundefined(ds[i].kind)
  ==>
  var m: msg_t;
  begin
    m := ds[i];
    undefine ds[i];
    assert m.kind = GRANT "source got a message that is not a GRANT";

    switch src_state
    case S_HOLD, S_OFF:
      -- every GRANT is ignored until the hold-off ends or the peer is set

    case S_RESTART:
      if m.ack then
        if m.epoch != src_epoch then
          src_adopt(m.epoch, m.edge, m.seq);
        end;
      end;

    case S_SYNC:
      if m.ack then
        -- a repeated answer is ignored, and with both hold-offs and the
        -- epoch rule no answer with a new epoch reaches a running source
        if m.epoch != src_epoch then
          error "synchronised source got an answer with a new epoch";
        end;
      elsif m.restart then
        if !src_guard then
          src_begin_restart();
        end;
      elsif m.epoch = src_epoch then
        if m.edge > src_grant then
          src_grant := m.edge;
        end;
        if m.seq = src_next then
          src_confirmed := true;
          undefine src_skip;
        end;
      end;
    end;
  end;
end;

-- Destination rules

rule "destination asks for restart"
  dst_state = D_UNSYNC & !ds_has_restart() & ds_room()
==>
begin
  send_grant_restart(false);
end;

-- The spare rule may hold back some of a restart's standing chunks, and the
-- standing rule grants them later.
ruleset standing: 0..STANDING do
rule "destination answers restart"
  dst_state = D_FLUSH & ds_room()
==>
begin
  dst_epoch := (dst_epoch + 1) % 4;
  if EPOCH_SKIP = 1 & dst_epoch = dst_asked then
    dst_epoch := (dst_epoch + 1) % 4;
  end;
  dst_zero();
  dst_grant := standing;
  dst_state := D_SYNC;
  dst_guard := true;
  send_grant(dst_epoch, dst_grant, STANDING, true, dst_asked_stale);
  undefine dst_asked;
  undefine dst_asked_stale;
end;
end;

-- One chunk per grant, into free space only: standing credit is renewed
-- while fewer than STANDING chunks are held, and beyond it the grant
-- follows demand. A chunk granted again starts with its slots empty.
rule "destination grants"
  dst_state = D_SYNC & dst_held() < BUF & dst_grant < SEQ_MAX / CHUNK & ds_room()
  & (dst_held() < STANDING | dst_grant * CHUNK < dst_demand)
==>
begin
  for k: 0..CHUNK - 1 do
    dst_clear_slot(dst_grant * CHUNK + k);
  end;
  dst_grant := dst_grant + 1;
  send_grant(dst_epoch, dst_grant, dst_sent, false, false);
end;

-- Loss may be declared at any time for an empty slot below the grant edge
-- on evidence that the cell was sent: a later cell has arrived, or the sent
-- edge is above E. The sweep also waits for the timeout, so every safety
-- result holds for it as well.
rule "destination marks cell lost"
  dst_state = D_SYNC & dst_expect < dst_grant * CHUNK
  & dst_slot[dst_expect % (BUF * CHUNK)].state = EMPTY
  & (dst_expect < dst_sent | exists k: 0..BUF * CHUNK - 1 do dst_slot[k].state = ARRIVED endexists)
==>
begin
  undefine obs_open;
  obs_orphan := true;
  dst_expect := dst_expect + 1;
end;

-- A returned slot is stepped over silently, inside a packet or between two
rule "destination steps over returned slot"
  dst_state = D_SYNC & dst_slot[dst_expect % (BUF * CHUNK)].state = RETURNED
==>
begin
  dst_clear_slot(dst_expect);
  dst_expect := dst_expect + 1;
end;

rule "destination releases cell"
  dst_state = D_SYNC & dst_slot[dst_expect % (BUF * CHUNK)].state = ARRIVED
==>
var pid: pid_t;
    first: boolean;
begin
  pid := dst_slot[dst_expect % (BUF * CHUNK)].pid;
  first := dst_slot[dst_expect % (BUF * CHUNK)].first;
  dst_clear_slot(dst_expect);

  if first then
    assert isundefined(obs_open) "first cell while a packet is open";
    assert isundefined(obs_last) | pid > obs_last "packet duplicated or out of order";
    obs_last := pid;
    obs_orphan := false;
    if pid = 1 | FIRST_LEN = 2 then
      obs_open := pid;
    end;
  elsif !obs_orphan then
    assert !isundefined(obs_open) "continuation cell without a packet";
    assert obs_open = pid "packet spliced from two packets";
    undefine obs_open;
  end;

  dst_expect := dst_expect + 1;
end;

ruleset i: sd_idx_t do
  rule "destination receives"
    !isundefined(sd[i].kind) & ds_room()
  ==>
  var m: msg_t;
  begin
    m := sd[i];
    undefine sd[i];
    assert m.kind != GRANT "destination got a GRANT";

    switch dst_state
    case D_HOLD, D_OFF:
      -- everything is ignored until the hold-off ends or the peer is set

    case D_UNSYNC:
      if m.kind = VS then
        if m.restart then
          dst_flush(m.epoch, m.stale_src);
        else
          send_grant_restart(m.stale_src);
        end;
      end;

    case D_FLUSH:
      -- the answer is on its way, so a VOQ_STATE or cell here is ignored

    case D_SYNC:
      if m.kind = VS & m.restart then
        -- a repeat carries the epoch the source had before the answer,
        -- and the answer's epoch always differs from it
        if dst_guard & !(EPOCH_NEW = 1 & m.epoch = dst_epoch) then
          send_grant(dst_epoch, dst_grant, STANDING, true, m.stale_src);
        else
          dst_flush(m.epoch, m.stale_src);
        end;
      elsif m.kind = VS then
        if m.epoch = dst_epoch then
          if m.demand > dst_demand then
            dst_demand := m.demand;
          end;
          if m.seq > dst_sent then
            dst_sent := m.seq;
          end;
          dst_mark_returned(m.skip, m.seq);
          send_grant(dst_epoch, dst_grant, dst_sent, false, m.stale_src);
        end;
      elsif m.epoch = dst_epoch & m.seq >= dst_expect then
        assert m.seq < dst_grant * CHUNK "cell beyond granted credit";
        switch dst_slot[m.seq % (BUF * CHUNK)].state
        case RETURNED:
          error "cell in a returned slot";
        case EMPTY:
          dst_slot[m.seq % (BUF * CHUNK)].state := ARRIVED;
          dst_slot[m.seq % (BUF * CHUNK)].pid := m.pid;
          dst_slot[m.seq % (BUF * CHUNK)].first := m.first;
        case ARRIVED:
          -- a duplicate
        end;
      end;
    end;
  end;
end;

-- Properties

invariant "source credit within destination space"
  (src_state = S_SYNC & dst_state = D_SYNC & src_epoch = dst_epoch)
  -> src_grant <= dst_grant;

invariant "destination grants only free space"
  dst_state = D_SYNC -> dst_held() <= BUF;

-- An idle flow whose sent edge is confirmed holds at most its standing
-- credit. Without standing credit that means no chunk once its credit
-- return is confirmed, and with it the partly used chunk is the standing one.
invariant "idle flow holds only standing credit"
  (src_state = S_SYNC & dst_state = D_SYNC & src_epoch = dst_epoch
   & host_queued() = 0 & src_confirmed & (STANDING > 0 | src_next % CHUNK = 0))
  -> dst_grant <= src_next / CHUNK + STANDING;

-- Progress: every state is quiescent or has a rule enabled (checked by the
-- verifier as deadlock), and from every state the flow pair can come back
-- into step and deliver or count everything offered.

rule "quiescent and synchronised"
  src_state = S_SYNC & dst_state = D_SYNC & src_epoch = dst_epoch
  & !(exists i: sd_idx_t do !isundefined(sd[i].kind) endexists)
  & !(exists i: ds_idx_t do !isundefined(ds[i].kind) endexists)
==>
begin
end;

liveness "flow pair synchronised"
  src_state = S_SYNC & dst_state = D_SYNC & src_epoch = dst_epoch;

liveness "offered traffic delivered or counted"
  src_state = S_SYNC & dst_state = D_SYNC & src_epoch = dst_epoch
  & src_taken = CELLS & dst_expect = src_next;
