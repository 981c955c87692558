-- Lydd-FA link parking: the adapter end and the switch end of one link

const
  CAP: 2;              -- cells in flight per direction
  ALLOC: 1;            -- receive buffer per end, in cells of one granule
  ADP_DATA: 1;         -- data cells the adapter offers over the run
  SW_DATA: 1;          -- data cells the switch offers over the run
  INIT_MOD: 4;         -- initialisation numbers wrap here
  MAX_FAULTS: 2;       -- cells lost or duplicated in one run
  MAX_DOWNS: 1;        -- link-up losses in one run
  MAX_REQ: 3;          -- changes of the park request in one run
  START_UP: 1;         -- 1: the run starts with the link initialised
  DUP_INIT: 0;         -- 1: the fabric may duplicate LINK_INIT and LINK_INIT_ACK

  -- Set to 0 to see the traces that led to these rules
  WAIT_ANSWER: 1;      -- a change of mind waits for the answer in flight
  RX_UNPARK_WAIT: 1;   -- the adapter takes cells normally once UNPARK is sent

type
  count_t: 0..7;
  init_t: 0..INIT_MOD - 1;
  kind_t: enum {DATA, CREDIT, SYNC, PARK, PARK_ACK, UNPARK, UNPARK_ACK, INIT, INIT_ACK};

  -- Fields a kind does not use stay undefined so equal cells compare equal
  cell_t: record
    kind: kind_t;
    count: count_t;      -- CREDIT limit, SYNC sent count
    num: init_t;         -- INIT and INIT_ACK number
  end;

  chan_idx_t: 0..CAP - 1;
  chan_t: record
    len: 0..CAP;
    cell: array [chan_idx_t] of cell_t;
  end;

  link_t: enum {L_INIT, L_UP};
  park_t: enum {P_ACTIVE, P_DRAIN, P_PARK_WAIT, P_PARKED, P_UNPARK_WAIT};

  -- Link-layer state that both ends keep
  end_t: record
    link: link_t;
    init_next: init_t;
    init_last: init_t;
    init_sent: boolean;
    ack_pending: boolean;
    ack_echo: init_t;
    credit_pending: boolean;
    sent: count_t;       -- granules sent since the link was cleared
    limit: count_t;      -- latest limit from the far end
    rcvd: count_t;       -- granules accounted
    ret: count_t;        -- granules returned
    buffered: count_t;   -- cells held in the receive buffer
    offered: count_t;    -- data cells sent over the run, never cleared
  end;

var
  ad: chan_t;          -- adapter to switch
  da: chan_t;          -- switch to adapter
  adp: end_t;
  sw: end_t;
  park: park_t;
  park_req: boolean;
  alloc_seen: count_t; -- limit of the first LINK_CREDIT after a clear
  sw_parked: boolean;
  faults: 0..MAX_FAULTS;
  downs: 0..MAX_DOWNS;
  req_changes: 0..MAX_REQ;

-- Channels, in order per direction

function room(c: chan_t): boolean;
begin
  return c.len < CAP;
end;

procedure chan_put(var c: chan_t; m: cell_t);
begin
  if c.len = CAP then
    error "channel full";
  end;
  c.cell[c.len] := m;
  c.len := c.len + 1;
end;

procedure chan_remove(var c: chan_t; i: chan_idx_t);
begin
  for j: chan_idx_t do
    if j >= i & j < c.len - 1 then
      c.cell[j] := c.cell[j + 1];
    end;
  end;
  undefine c.cell[c.len - 1];
  c.len := c.len - 1;
end;

-- A duplicate arrives right behind its original
procedure chan_dup(var c: chan_t; i: chan_idx_t);
begin
  for j: chan_idx_t do
    if CAP - 1 - j > i & CAP - 1 - j <= c.len then
      c.cell[CAP - 1 - j] := c.cell[CAP - 2 - j];
    end;
  end;
  c.len := c.len + 1;
end;

function has_kind(c: chan_t; k: kind_t): boolean;
begin
  return exists i: chan_idx_t do i < c.len & c.cell[i].kind = k endexists;
end;

procedure send(var c: chan_t; k: kind_t);
var m: cell_t;
begin
  undefine m;
  m.kind := k;
  chan_put(c, m);
end;

procedure send_count(var c: chan_t; k: kind_t; n: count_t);
var m: cell_t;
begin
  undefine m;
  m.kind := k;
  m.count := n;
  chan_put(c, m);
end;

procedure send_num(var c: chan_t; k: kind_t; n: init_t);
var m: cell_t;
begin
  undefine m;
  m.kind := k;
  m.num := n;
  chan_put(c, m);
end;

-- Link layer of one end

procedure link_clear(var e: end_t);
begin
  e.sent := 0;
  e.limit := 0;
  e.rcvd := 0;
  e.ret := 0;
  e.buffered := 0;
end;

procedure link_lost(var e: end_t);
begin
  link_clear(e);
  e.link := L_INIT;
  e.init_sent := false;
  e.ack_pending := false;
  undefine e.ack_echo;
  e.credit_pending := false;
  undefine e.init_last;
end;

function balance(e: end_t): count_t;
begin
  if e.limit >= e.sent then
    return e.limit - e.sent;
  end;
  return 0;
end;

procedure adp_clear_park();
begin
  park := P_ACTIVE;
  undefine alloc_seen;
end;

procedure sw_clear_park();
begin
  sw_parked := false;
end;

-- LINK_INIT, LINK_INIT_ACK, LINK_CREDIT and LINK_SYNC at one end. Sets
-- cleared when the cell cleared the link.
procedure take_link_cell(var e: end_t; m: cell_t; var cleared: boolean);
var shortfall: count_t;
begin
  cleared := false;
  switch m.kind
  case INIT:
    link_clear(e);
    e.ack_pending := true;
    e.ack_echo := m.num;
    if e.link = L_UP then
      e.credit_pending := true;
    end;
    cleared := true;
  case INIT_ACK:
    if e.link = L_INIT & e.init_sent & m.num = e.init_last then
      link_clear(e);
      e.link := L_UP;
      e.credit_pending := true;
      cleared := true;
    end;
  case CREDIT:
    if e.link = L_UP then
      e.limit := m.count;
    end;
  case SYNC:
    if e.link = L_UP & m.count > e.rcvd then
      shortfall := m.count - e.rcvd;
      e.rcvd := e.rcvd + shortfall;
      e.ret := e.ret + shortfall;
    end;
  else
  end;
end;

-- No LINK_CREDIT or LINK_SYNC from PARK to UNPARK_ACK
function adp_quiet(): boolean;
begin
  return park = P_PARK_WAIT | park = P_PARKED | park = P_UNPARK_WAIT;
end;

startstate
begin
  undefine ad;
  ad.len := 0;
  undefine da;
  da.len := 0;
  undefine adp;
  undefine sw;
  adp.init_next := 0;
  sw.init_next := 0;
  link_lost(adp);
  link_lost(sw);
  adp.offered := 0;
  sw.offered := 0;
  park := P_ACTIVE;
  park_req := false;
  undefine alloc_seen;
  if START_UP = 1 then
    adp.link := L_UP;
    sw.link := L_UP;
    adp.limit := ALLOC;
    sw.limit := ALLOC;
    alloc_seen := ALLOC;
  end;
  sw_parked := false;
  faults := 0;
  downs := 0;
  req_changes := 0;
end;

-- Faults: loss of any cell, duplication of a link-local cell, and link-up
-- loss. A link never duplicates a cell, so duplicates stand for the repeats
-- of a timer that ran out early. Data cells are never duplicated because link
-- credit does not allow for it, and LINK_INIT only when DUP_INIT is set.

function may_dup(m: cell_t): boolean;
begin
  return m.kind != DATA & (DUP_INIT = 1 | (m.kind != INIT & m.kind != INIT_ACK));
end;

ruleset i: chan_idx_t do
  rule "lose cell to switch"
    i < ad.len & faults < MAX_FAULTS
  ==>
  begin
    faults := faults + 1;
    chan_remove(ad, i);
  end;

  rule "duplicate cell to switch"
    i < ad.len & room(ad) & faults < MAX_FAULTS & may_dup(ad.cell[i])
  ==>
  begin
    faults := faults + 1;
    chan_dup(ad, i);
  end;

  rule "lose cell to adapter"
    i < da.len & faults < MAX_FAULTS
  ==>
  begin
    faults := faults + 1;
    chan_remove(da, i);
  end;

  rule "duplicate cell to adapter"
    i < da.len & room(da) & faults < MAX_FAULTS & may_dup(da.cell[i])
  ==>
  begin
    faults := faults + 1;
    chan_dup(da, i);
  end;
end;

-- Both gaskets see link-up fall and rise again. Every cell in flight is lost.
rule "link-up lost"
  downs < MAX_DOWNS
==>
begin
  downs := downs + 1;
  undefine ad;
  ad.len := 0;
  undefine da;
  da.len := 0;
  link_lost(adp);
  link_lost(sw);
  adp_clear_park();
  sw_clear_park();
end;

-- Park request from the park controller

rule "park request changes"
  req_changes < MAX_REQ
==>
begin
  req_changes := req_changes + 1;
  park_req := !park_req;
end;

-- Link initialisation, the same at both ends

rule "adapter sends LINK_INIT"
  adp.link = L_INIT & room(ad)
==>
begin
  send_num(ad, INIT, adp.init_next);
  adp.init_last := adp.init_next;
  adp.init_next := (adp.init_next + 1) % INIT_MOD;
  adp.init_sent := true;
end;

rule "switch sends LINK_INIT"
  sw.link = L_INIT & room(da)
==>
begin
  send_num(da, INIT, sw.init_next);
  sw.init_last := sw.init_next;
  sw.init_next := (sw.init_next + 1) % INIT_MOD;
  sw.init_sent := true;
end;

rule "adapter answers LINK_INIT"
  adp.ack_pending & room(ad)
==>
begin
  send_num(ad, INIT_ACK, adp.ack_echo);
  adp.ack_pending := false;
  undefine adp.ack_echo;
end;

rule "switch answers LINK_INIT"
  sw.ack_pending & room(da)
==>
begin
  send_num(da, INIT_ACK, sw.ack_echo);
  sw.ack_pending := false;
  undefine sw.ack_echo;
end;

-- Link credit. A LINK_CREDIT goes when one is owed, or at any time for the
-- periodic one, and a LINK_SYNC at any time.

rule "adapter sends LINK_CREDIT"
  adp.link = L_UP & !adp_quiet() & room(ad)
  & (adp.credit_pending | !has_kind(ad, CREDIT))
==>
begin
  send_count(ad, CREDIT, ALLOC + adp.ret);
  adp.credit_pending := false;
end;

rule "adapter sends LINK_SYNC"
  adp.link = L_UP & !adp_quiet() & room(ad) & !has_kind(ad, SYNC)
==>
begin
  send_count(ad, SYNC, adp.sent);
end;

rule "switch sends LINK_CREDIT"
  sw.link = L_UP & !sw_parked & room(da)
  & (sw.credit_pending | !has_kind(da, CREDIT))
==>
begin
  send_count(da, CREDIT, ALLOC + sw.ret);
  sw.credit_pending := false;
end;

rule "switch sends LINK_SYNC"
  sw.link = L_UP & !sw_parked & room(da) & !has_kind(da, SYNC)
==>
begin
  send_count(da, SYNC, sw.sent);
end;

-- Data cells and their receive buffers

rule "adapter sends data"
  adp.link = L_UP & park = P_ACTIVE & balance(adp) >= 1 & adp.offered < ADP_DATA
  & room(ad)
==>
begin
  send(ad, DATA);
  adp.sent := adp.sent + 1;
  adp.offered := adp.offered + 1;
end;

rule "switch sends data"
  sw.link = L_UP & !sw_parked & balance(sw) >= 1
  & sw.offered < SW_DATA & room(da)
==>
begin
  send(da, DATA);
  sw.sent := sw.sent + 1;
  sw.offered := sw.offered + 1;
end;

rule "adapter forwards a cell"
  adp.buffered > 0
==>
begin
  adp.buffered := adp.buffered - 1;
  adp.ret := adp.ret + 1;
end;

rule "switch forwards a cell"
  sw.buffered > 0
==>
begin
  sw.buffered := sw.buffered - 1;
  sw.ret := sw.ret + 1;
end;

-- Adapter park handshake

rule "adapter starts to drain"
  park = P_ACTIVE & park_req & adp.link = L_UP
==>
begin
  park := P_DRAIN;
end;

rule "adapter stops draining"
  park = P_DRAIN & !park_req
==>
begin
  park := P_ACTIVE;
end;

rule "adapter sends PARK"
  park = P_DRAIN & park_req & !isundefined(alloc_seen)
  & balance(adp) = alloc_seen & adp.limit >= adp.sent & room(ad)
==>
begin
  if has_kind(ad, DATA) then
    error "PARK sent with a data cell in flight";
  end;
  if sw.link = L_UP & sw.buffered != 0 then
    error "PARK sent with credit still held at the switch";
  end;
  send(ad, PARK);
  park := P_PARK_WAIT;
end;

rule "adapter repeats PARK"
  park = P_PARK_WAIT & room(ad)
==>
begin
  send(ad, PARK);
end;

rule "adapter sends UNPARK"
  (park = P_PARKED & !park_req & room(ad))
  | (WAIT_ANSWER = 0 & park = P_PARK_WAIT & !park_req & room(ad))
==>
begin
  send(ad, UNPARK);
  park := P_UNPARK_WAIT;
end;

rule "adapter repeats UNPARK"
  park = P_UNPARK_WAIT & room(ad)
==>
begin
  send(ad, UNPARK);
end;

rule "adapter parks again before UNPARK_ACK"
  WAIT_ANSWER = 0 & park = P_UNPARK_WAIT & park_req & room(ad)
==>
begin
  send(ad, PARK);
  park := P_PARK_WAIT;
end;

-- Adapter receive

rule "adapter receives"
  da.len > 0
==>
var m: cell_t;
var cleared: boolean;
begin
  m := da.cell[0];
  chan_remove(da, 0);
  if adp.link = L_INIT & m.kind != INIT & m.kind != INIT_ACK then
    -- discarded in INIT
  else
    switch m.kind
    case DATA:
      if park = P_PARKED | (RX_UNPARK_WAIT = 0 & park = P_UNPARK_WAIT) then
        error "adapter received a data cell between PARK_ACK and UNPARK_ACK";
      end;
      if adp.buffered >= ALLOC then
        error "adapter receive buffer overrun";
      end;
      adp.rcvd := adp.rcvd + 1;
      adp.buffered := adp.buffered + 1;
    case PARK, UNPARK:
      -- the adapter ignores park requests from the switch
    case PARK_ACK:
      switch park
      case P_PARK_WAIT:
        park := P_PARKED;
      case P_PARKED, P_UNPARK_WAIT:
        -- a repeat answering a repeated PARK
      else
        error "PARK_ACK while active or draining";
      end;
    case UNPARK_ACK:
      switch park
      case P_UNPARK_WAIT:
        park := P_ACTIVE;
        adp.credit_pending := true;
      case P_ACTIVE, P_DRAIN, P_PARK_WAIT:
        -- a repeat answering a repeated UNPARK
      else
        error "UNPARK_ACK while parked";
      end;
    case CREDIT:
      if adp.link = L_UP & isundefined(alloc_seen) then
        if adp.sent != 0 then
          error "first LINK_CREDIT after cells were sent";
        end;
        alloc_seen := m.count;
      end;
      take_link_cell(adp, m, cleared);
    else
      take_link_cell(adp, m, cleared);
      if cleared then
        adp_clear_park();
      end;
    end;
  end;
end;

-- Switch receive. The switch answers a park cell at once, behind the cells it
-- has already started.

rule "switch receives"
  ad.len > 0 & (room(da) | (ad.cell[0].kind != PARK & ad.cell[0].kind != UNPARK))
==>
var m: cell_t;
var cleared: boolean;
begin
  m := ad.cell[0];
  chan_remove(ad, 0);
  if sw.link = L_INIT & m.kind != INIT & m.kind != INIT_ACK then
    -- discarded in INIT
  else
    switch m.kind
    case DATA:
      if sw_parked then
        error "switch received a data cell after PARK";
      end;
      if sw.buffered >= ALLOC then
        error "switch receive buffer overrun";
      end;
      sw.rcvd := sw.rcvd + 1;
      sw.buffered := sw.buffered + 1;
    case PARK:
      sw_parked := true;
      send(da, PARK_ACK);
    case UNPARK:
      sw_parked := false;
      send(da, UNPARK_ACK);
    case PARK_ACK, UNPARK_ACK:
      error "switch received a park answer";
    else
      take_link_cell(sw, m, cleared);
      if cleared then
        sw_clear_park();
      end;
    end;
  end;
end;

-- Properties

invariant "credit balance never above the allocation"
  (adp.link = L_UP & !isundefined(alloc_seen)) -> balance(adp) <= alloc_seen;

rule "link settled"
  ad.len = 0 & da.len = 0
==>
begin
end;

-- From every state the link can end as the park controller asks, once the
-- request stops changing: parked at both ends, or up and usable at both.
liveness "link ends as asked"
  adp.link = L_UP & sw.link = L_UP
  & ((park_req & park = P_PARKED & sw_parked)
     | (!park_req & park = P_ACTIVE & !sw_parked));
