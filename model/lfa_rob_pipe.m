-- Lydd-FA reorder buffer: arrival, release, loss sweep and chunk free, cycle by cycle

const
  NUM_CTX: 2;
  NUM_PCHUNKS: 2;
  SLOTS: 2;             -- slots per chunk (4 in the design)
  CHUNKS_PER_CTX: 2;    -- chunks each context is granted over the run
  SEQ_END: 4;           -- CHUNKS_PER_CTX * SLOTS

  -- Set to 0 to see the traces that led to these rules
  LOST_BYPASS: 1;       -- accept stage sees the sweep's mark of the same cycle
  NEXT_BYPASS: 1;       -- commit takes a grant of the same cycle as its next chunk

type
  ctx_t: 0..NUM_CTX - 1;
  pchunk_t: 0..NUM_PCHUNKS - 1;
  slot_idx_t: 0..SLOTS - 1;
  seq_t: 0..SEQ_END;
  cno_t: 0..CHUNKS_PER_CTX;
  stream_t: 0..0;

  slot_state_t: enum {EMPTY, FILLING, ARRIVED, LOST, RELEASED};
  slot_t: record
    state: slot_state_t;
    ctx: ctx_t;          -- observer tag of the cell written into the slot
    seq: seq_t;
  end;

  entry_t: record
    valid: boolean;
    ctx: ctx_t;
    cno: cno_t;
  end;

  context_t: record
    expect: seq_t;                        -- E
    grant: cno_t;                         -- G, in chunks
    chunks: array [0..CHUNKS_PER_CTX - 1] of pchunk_t;   -- by chunk number
  end;

  -- A stream holds the cell being written (body), one checked cell whose
  -- first beat waits behind it (queued), and one header in lookup
  cell_state_t: enum {ST_IDLE, ST_BODY, ST_DISCARD};
  cell_rec_t: record
    state: cell_state_t;
    ctx: ctx_t;
    seq: seq_t;
    pchunk: pchunk_t;
  end;
  lookup_rec_t: record
    valid: boolean;
    ctx: ctx_t;
    seq: seq_t;
    hit: boolean;        -- lookup result
    pchunk: pchunk_t;
  end;
  stream_rec_t: record
    body: cell_rec_t;
    queued: cell_rec_t;
    lookup: lookup_rec_t;
  end;

  -- One cycle of header input: 0 none, 1.. header of cell (ctx, seq)
  input_t: 0..NUM_CTX * SEQ_END;

var
  table: array [pchunk_t] of entry_t;
  slots: array [pchunk_t] of array [slot_idx_t] of slot_t;
  expect_map: array [pchunk_t] of array [slot_idx_t] of boolean;  -- slot of E
  head_missing: array [ctx_t] of boolean;
  ready: array [ctx_t] of boolean;
  ctx: array [ctx_t] of context_t;
  stream: array [stream_t] of stream_rec_t;
  b_valid: boolean;        -- a cell picked last cycle is committed this cycle
  b_ctx: ctx_t;
  b_pchunk: pchunk_t;
  b_index: slot_idx_t;
  sweep_ptr: pchunk_t;

function has_head(c: ctx_t): boolean;
begin
  return ctx[c].expect < SEQ_END & ctx[c].expect / SLOTS < ctx[c].grant;
end;

function settled(st: slot_state_t): boolean;
begin
  return st = ARRIVED | st = LOST;
end;

startstate
begin
  for p: pchunk_t do
    table[p].valid := false;
    undefine table[p].ctx;
    undefine table[p].cno;
    for k: slot_idx_t do
      slots[p][k].state := EMPTY;
      undefine slots[p][k].ctx;
      undefine slots[p][k].seq;
      expect_map[p][k] := false;
    end;
  end;
  for c: ctx_t do
    ctx[c].expect := 0;
    ctx[c].grant := 0;
    undefine ctx[c].chunks;
    head_missing[c] := true;
    ready[c] := false;
  end;
  for s: stream_t do
    stream[s].body.state := ST_IDLE;
    undefine stream[s].body.ctx;
    undefine stream[s].body.seq;
    undefine stream[s].body.pchunk;
    stream[s].queued.state := ST_IDLE;
    undefine stream[s].queued.ctx;
    undefine stream[s].queued.seq;
    undefine stream[s].queued.pchunk;
    stream[s].lookup.valid := false;
    undefine stream[s].lookup.ctx;
    undefine stream[s].lookup.seq;
    undefine stream[s].lookup.hit;
    undefine stream[s].lookup.pchunk;
  end;
  b_valid := false;
  undefine b_ctx;
  undefine b_pchunk;
  undefine b_index;
  sweep_ptr := 0;
end;

-- One clock cycle. Every stage reads the state at the start of the cycle
-- and its writes take effect at the end, except where a rule below names a
-- same-cycle bypass.
ruleset in0: input_t; end0: boolean; alloc: 0..NUM_PCHUNKS * NUM_CTX; sweep_fire: boolean;
        egress_ready: boolean do
rule "cycle"
  -- the last beat of the cell being written may come in any cycle, and a
  -- header enters only when the checked cell will find a place
  (end0 -> stream[0].body.state != ST_IDLE)
  & (in0 != 0 -> (stream[0].queued.state = ST_IDLE
                  & !(stream[0].lookup.valid & stream[0].body.state != ST_IDLE)))
  -- a header names a cell the destination granted
  & (in0 != 0 -> ((in0 - 1) % SEQ_END) / SLOTS < ctx[(in0 - 1) / SEQ_END].grant)
  -- egrant grants the next chunk of a context from a chunk free at cycle start
  & (alloc = 0
     | (!table[(alloc - 1) % NUM_PCHUNKS].valid
        & ctx[(alloc - 1) / NUM_PCHUNKS].grant < CHUNKS_PER_CTX))
==>
var
  input: array [stream_t] of input_t;
  last: array [stream_t] of boolean;
  checked: cell_rec_t;
  old_slots: array [pchunk_t] of array [slot_idx_t] of slot_t;
  old_table: array [pchunk_t] of entry_t;
  old_ctx: array [ctx_t] of context_t;
  old_expect: array [pchunk_t] of array [slot_idx_t] of boolean;
  old_missing: array [ctx_t] of boolean;
  old_ready: array [ctx_t] of boolean;
  old_b_valid: boolean;
  c: ctx_t;
  seq: seq_t;
  p: pchunk_t;
  k: slot_idx_t;
  ok: boolean;
  found: boolean;
  taken: boolean;       -- this cycle's grant became the commit's next chunk
  next_p: pchunk_t;
  next_k: slot_idx_t;
begin
  input[0] := in0;
  last[0] := end0;
  old_slots := slots;
  old_table := table;
  old_ctx := ctx;
  old_expect := expect_map;
  old_missing := head_missing;
  old_ready := ready;
  old_b_valid := b_valid;
  taken := false;

  -- Loss sweep, one physical chunk per cycle: its expected slot gives E
  p := sweep_ptr;
  sweep_ptr := (sweep_ptr + 1) % NUM_PCHUNKS;
  if old_table[p].valid then
    for j: slot_idx_t do
      if old_expect[p][j] then
        c := old_table[p].ctx;
        assert old_ctx[c].expect = old_table[p].cno * SLOTS + j "expected slot is not E";
        if sweep_fire & old_slots[p][j].state = EMPTY then
          assert old_ctx[c].expect / SLOTS < old_ctx[c].grant "sweep at or past the grant edge";
          slots[p][j].state := LOST;
          ready[c] := true;
        end;
      end;
    end;
  end;

  for s: stream_t do
    -- Last beat of the cell being written; the queued cell moves up
    if last[s] then
      if stream[s].body.state = ST_BODY then
        p := stream[s].body.pchunk;
        k := stream[s].body.seq % SLOTS;
        c := stream[s].body.ctx;
        assert slots[p][k].state = FILLING & slots[p][k].ctx = c
               & slots[p][k].seq = stream[s].body.seq "payload written into a slot the cell lost";
        slots[p][k].state := ARRIVED;
        if old_expect[p][k] then
          ready[c] := true;
        end;
      end;
      stream[s].body := stream[s].queued;
      stream[s].queued.state := ST_IDLE;
      undefine stream[s].queued.ctx;
      undefine stream[s].queued.seq;
      undefine stream[s].queued.pchunk;
    end;

    -- Accept stage: the header looked up last cycle marks its slot filling,
    -- also while the cell before it is still being written
    if stream[s].lookup.valid then
      c := stream[s].lookup.ctx;
      seq := stream[s].lookup.seq;
      ok := stream[s].lookup.hit;
      if ok then
        p := stream[s].lookup.pchunk;
        k := seq % SLOTS;
        ok := old_slots[p][k].state = EMPTY;
        if LOST_BYPASS = 1 then
          -- slots[] already holds this cycle's sweep mark, so a slot marked
          -- lost in the same cycle drops the cell
          ok := ok & slots[p][k].state = EMPTY;
        end;
      end;
      checked.ctx := c;
      checked.seq := seq;
      if ok then
        assert table[p].valid & table[p].ctx = c & table[p].cno = seq / SLOTS
          "cell written into a chunk it does not own";
        assert slots[p][k].state = EMPTY "filling slot marked lost, or owned twice";
        slots[p][k].ctx := c;
        slots[p][k].seq := seq;
        slots[p][k].state := FILLING;
        checked.state := ST_BODY;
        checked.pchunk := p;
      else
        checked.state := ST_DISCARD;
        undefine checked.pchunk;
      end;
      if stream[s].body.state = ST_IDLE then
        stream[s].body := checked;
      else
        assert stream[s].queued.state = ST_IDLE "checked cell finds no place";
        stream[s].queued := checked;
      end;
      undefine checked;
      stream[s].lookup.valid := false;
      undefine stream[s].lookup.ctx;
      undefine stream[s].lookup.seq;
      undefine stream[s].lookup.hit;
      undefine stream[s].lookup.pchunk;
    end;

    -- Lookup stage: window, chunk table and slot state at cycle start
    if input[s] != 0 then
      c := (input[s] - 1) / SEQ_END;
      seq := (input[s] - 1) % SEQ_END;
      stream[s].lookup.valid := true;
      stream[s].lookup.ctx := c;
      stream[s].lookup.seq := seq;
      stream[s].lookup.hit := false;
      if seq >= old_ctx[c].expect then
        for q: pchunk_t do
          if old_table[q].valid & old_table[q].ctx = c & old_table[q].cno = seq / SLOTS
             & old_slots[q][seq % SLOTS].state = EMPTY then
            stream[s].lookup.hit := true;
            stream[s].lookup.pchunk := q;
          end;
        end;
      end;
    end;
  end;

  -- Release B: commit the cell picked last cycle against the current slot state
  if old_b_valid then
    c := b_ctx;
    p := b_pchunk;
    k := b_index;
    assert has_head(c) & old_ctx[c].chunks[old_ctx[c].expect / SLOTS] = p
           & old_ctx[c].expect % SLOTS = k "commit of a slot other than E";
    assert settled(old_slots[p][k].state) "commit of an unsettled slot";
    if old_slots[p][k].state = ARRIVED then
      assert old_slots[p][k].ctx = c & old_slots[p][k].seq = old_ctx[c].expect
        "cell released out of order or from another flow";
      slots[p][k].state := RELEASED;
    end;
    ctx[c].expect := old_ctx[c].expect + 1;
    expect_map[p][k] := false;

    -- the expected slot moves on: in the chunk, to the next granted chunk,
    -- or to a chunk granted in this cycle
    found := false;
    if k + 1 < SLOTS then
      found := true;
      next_p := p;
      next_k := k + 1;
    else
      for q: pchunk_t do
        if old_table[q].valid & old_table[q].ctx = c & old_table[q].cno = old_table[p].cno + 1 then
          found := true;
          next_p := q;
          next_k := 0;
        end;
      end;
      if !found & NEXT_BYPASS = 1 & alloc != 0 & (alloc - 1) / NUM_PCHUNKS = c then
        taken := true;
        expect_map[(alloc - 1) % NUM_PCHUNKS][0] := true;
      end;
    end;
    if found then
      expect_map[next_p][next_k] := true;
      ready[c] := settled(slots[next_p][next_k].state);
    else
      ready[c] := false;
      if !taken then
        head_missing[c] := true;
      end;
    end;
    b_valid := false;
    undefine b_ctx;
    undefine b_pchunk;
    undefine b_index;
  end;

  -- Release A: pick a ready context; its head chunk is the chunk with an
  -- expected slot. One class, so nothing is picked while B is busy.
  if !old_b_valid & egress_ready then
    for d: ctx_t do
      if !b_valid & old_ready[d] then
        for q: pchunk_t do
          for j: slot_idx_t do
            if old_table[q].valid & old_table[q].ctx = d & old_expect[q][j] then
              b_valid := true;
              b_ctx := d;
              b_pchunk := q;
              b_index := j;
            end;
          end;
        end;
        assert b_valid "ready context without an expected slot";
      end;
    end;
  end;

  -- Chunk free: E has left the chunk and no slot of it is filling
  for d: ctx_t do
    for n: 0..CHUNKS_PER_CTX - 1 do
      if n < ctx[d].grant & !isundefined(ctx[d].chunks[n]) & ctx[d].expect >= (n + 1) * SLOTS then
        p := ctx[d].chunks[n];
        if table[p].valid & table[p].ctx = d & table[p].cno = n
           & !(exists j: slot_idx_t do slots[p][j].state = FILLING endexists) then
          for j: slot_idx_t do
            assert slots[p][j].state != ARRIVED "chunk freed with an undelivered cell";
            assert !expect_map[p][j] "chunk freed while it holds E";
            slots[p][j].state := EMPTY;
            undefine slots[p][j].ctx;
            undefine slots[p][j].seq;
          end;
          table[p].valid := false;
          undefine table[p].ctx;
          undefine table[p].cno;
          undefine ctx[d].chunks[n];
        end;
      end;
    end;
  end;

  -- Chunk allocation from egrant, visible to lookups next cycle
  if alloc != 0 then
    p := (alloc - 1) % NUM_PCHUNKS;
    c := (alloc - 1) / NUM_PCHUNKS;
    assert !table[p].valid "chunk allocated twice";
    table[p].valid := true;
    table[p].ctx := c;
    table[p].cno := ctx[c].grant;
    ctx[c].chunks[ctx[c].grant] := p;
    ctx[c].grant := ctx[c].grant + 1;
    if old_missing[c] then
      assert !taken "grant taken twice";
      expect_map[p][0] := true;
      head_missing[c] := false;
    end;
  end;
end;
end;

invariant "no physical chunk held by two chunk numbers"
  forall a: ctx_t do forall n: 0..CHUNKS_PER_CTX - 1 do
    forall b: ctx_t do forall m: 0..CHUNKS_PER_CTX - 1 do
      (!isundefined(ctx[a].chunks[n]) & !isundefined(ctx[b].chunks[m])
       & ctx[a].chunks[n] = ctx[b].chunks[m]) -> (a = b & n = m)
    endforall endforall
  endforall endforall;

invariant "filling slot belongs to a live chunk"
  forall p: pchunk_t do forall k: slot_idx_t do
    slots[p][k].state = FILLING -> table[p].valid
  endforall endforall;

invariant "the expected slot marks E of a context whose chunk is granted"
  forall c: ctx_t do
    (has_head(c) -> expect_map[ctx[c].chunks[ctx[c].expect / SLOTS]][ctx[c].expect % SLOTS]
                    & !head_missing[c])
    & ((ctx[c].expect < SEQ_END & !has_head(c)) -> head_missing[c])
  endforall;

invariant "an expected slot belongs to a live chunk at E"
  forall p: pchunk_t do forall k: slot_idx_t do
    expect_map[p][k] -> (table[p].valid
                         & ctx[table[p].ctx].expect = table[p].cno * SLOTS + k)
  endforall endforall;

invariant "ready is set exactly when the expected cell has settled"
  forall c: ctx_t do
    (b_valid & b_ctx = c)
    | (ready[c] = (has_head(c)
                   & settled(slots[ctx[c].chunks[ctx[c].expect / SLOTS]][ctx[c].expect % SLOTS].state)))
  endforall;
