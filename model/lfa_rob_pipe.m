-- Lydd-FA reorder buffer: arrival, release, loss sweep and chunk free, cycle by cycle

const
  NUM_CTX: 2;
  NUM_PCHUNKS: 2;
  SLOTS: 2;             -- slots per chunk (4 in the design)
  CHUNKS_PER_CTX: 2;    -- chunks each context is granted over the run
  SEQ_END: 4;           -- CHUNKS_PER_CTX * SLOTS

  -- Set to 0 to see the traces that led to these rules
  LOST_BYPASS: 1;       -- accept stage sees the sweep's mark of the same cycle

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

  stream_state_t: enum {ST_IDLE, ST_LOOKUP, ST_BODY, ST_DISCARD};
  stream_rec_t: record
    state: stream_state_t;
    ctx: ctx_t;
    seq: seq_t;
    hit: boolean;        -- lookup result
    pchunk: pchunk_t;
  end;

  -- One cycle of inputs: 0 none or stall, 1 end-of-cell beat,
  -- 2.. header of cell (ctx, seq)
  input_t: 0..1 + NUM_CTX * SEQ_END;

var
  table: array [pchunk_t] of entry_t;
  slots: array [pchunk_t] of array [slot_idx_t] of slot_t;
  ctx: array [ctx_t] of context_t;
  stream: array [stream_t] of stream_rec_t;
  out_busy: boolean;       -- egress is between the two beats of a cell
  out_ctx: ctx_t;
  sweep_ptr: ctx_t;

function has_head(c: ctx_t): boolean;
begin
  return ctx[c].expect < SEQ_END & ctx[c].expect / SLOTS < ctx[c].grant;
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
    end;
  end;
  for c: ctx_t do
    ctx[c].expect := 0;
    ctx[c].grant := 0;
    undefine ctx[c].chunks;
  end;
  for s: stream_t do
    stream[s].state := ST_IDLE;
    undefine stream[s].ctx;
    undefine stream[s].seq;
    undefine stream[s].hit;
    undefine stream[s].pchunk;
  end;
  out_busy := false;
  undefine out_ctx;
  sweep_ptr := 0;
end;

-- One clock cycle. Every stage reads the state at the start of the cycle
-- and its writes take effect at the end, except where a rule below names a
-- same-cycle bypass.
ruleset in0: input_t; alloc: 0..NUM_PCHUNKS * NUM_CTX; sweep_fire: boolean;
        egress_ready: boolean do
rule "cycle"
  -- inputs a stream can take in its state
  ((stream[0].state = ST_IDLE & (in0 = 0 | in0 >= 2))
   | (stream[0].state != ST_IDLE & in0 <= 1))
  -- a header names a cell the destination granted
  & (in0 >= 2 -> ((in0 - 2) % SEQ_END) / SLOTS < ctx[(in0 - 2) / SEQ_END].grant)
  -- egrant grants the next chunk of a context from a chunk free at cycle start
  & (alloc = 0
     | (!table[(alloc - 1) % NUM_PCHUNKS].valid
        & ctx[(alloc - 1) / NUM_PCHUNKS].grant < CHUNKS_PER_CTX))
==>
var
  input: array [stream_t] of input_t;
  old_slots: array [pchunk_t] of array [slot_idx_t] of slot_t;
  old_table: array [pchunk_t] of entry_t;
  old_ctx: array [ctx_t] of context_t;
  c: ctx_t;
  seq: seq_t;
  p: pchunk_t;
  k: slot_idx_t;
  ok: boolean;
begin
  input[0] := in0;
  old_slots := slots;
  old_table := table;
  old_ctx := ctx;

  -- Loss sweep, one context per cycle
  c := sweep_ptr;
  sweep_ptr := (sweep_ptr + 1) % NUM_CTX;
  if sweep_fire & old_ctx[c].expect < SEQ_END
     & !isundefined(old_ctx[c].chunks[old_ctx[c].expect / SLOTS]) then
    p := old_ctx[c].chunks[old_ctx[c].expect / SLOTS];
    k := old_ctx[c].expect % SLOTS;
    if old_slots[p][k].state = EMPTY then
      assert old_ctx[c].expect / SLOTS < old_ctx[c].grant "sweep at or past the grant edge";
      slots[p][k].state := LOST;
    end;
  end;

  -- Accept stage: the header looked up last cycle marks its slot filling
  for s: stream_t do
    if stream[s].state = ST_LOOKUP then
      c := stream[s].ctx;
      seq := stream[s].seq;
      ok := stream[s].hit;
      if ok then
        p := stream[s].pchunk;
        k := seq % SLOTS;
        ok := old_slots[p][k].state = EMPTY;
        if LOST_BYPASS = 1 then
          -- slots[] already holds this cycle's sweep mark, so a slot marked
          -- lost in the same cycle drops the cell
          ok := ok & slots[p][k].state = EMPTY;
        end;
      end;
      if ok then
        assert table[p].valid & table[p].ctx = c & table[p].cno = seq / SLOTS
          "cell written into a chunk it does not own";
        assert slots[p][k].state = EMPTY "filling slot marked lost, or owned twice";
        slots[p][k].ctx := c;
        slots[p][k].seq := seq;
        if input[s] = 1 then
          slots[p][k].state := ARRIVED;
          stream[s].state := ST_IDLE;
          undefine stream[s].ctx;
          undefine stream[s].seq;
          undefine stream[s].pchunk;
        else
          slots[p][k].state := FILLING;
          stream[s].state := ST_BODY;
        end;
      else
        if input[s] = 1 then
          stream[s].state := ST_IDLE;
          undefine stream[s].ctx;
          undefine stream[s].seq;
          undefine stream[s].pchunk;
        else
          stream[s].state := ST_DISCARD;
          undefine stream[s].pchunk;
        end;
      end;
      undefine stream[s].hit;

    elsif stream[s].state = ST_BODY & input[s] = 1 then
      p := stream[s].pchunk;
      k := stream[s].seq % SLOTS;
      assert slots[p][k].state = FILLING & slots[p][k].ctx = stream[s].ctx
             & slots[p][k].seq = stream[s].seq "payload written into a slot the cell lost";
      slots[p][k].state := ARRIVED;
      stream[s].state := ST_IDLE;
      undefine stream[s].ctx;
      undefine stream[s].seq;
      undefine stream[s].pchunk;

    elsif stream[s].state = ST_DISCARD & input[s] = 1 then
      stream[s].state := ST_IDLE;
      undefine stream[s].ctx;
      undefine stream[s].seq;

    elsif stream[s].state = ST_IDLE & input[s] >= 2 then
      -- Lookup stage: window, chunk table and slot state at cycle start
      c := (input[s] - 2) / SEQ_END;
      seq := (input[s] - 2) % SEQ_END;
      stream[s].state := ST_LOOKUP;
      stream[s].ctx := c;
      stream[s].seq := seq;
      stream[s].hit := false;
      if seq >= old_ctx[c].expect then
        for q: pchunk_t do
          if old_table[q].valid & old_table[q].ctx = c & old_table[q].cno = seq / SLOTS
             & old_slots[q][seq % SLOTS].state = EMPTY then
            stream[s].hit := true;
            stream[s].pchunk := q;
          end;
        end;
      end;
    end;
  end;

  -- Release: the egress walks the head chunk of one context at a time
  if out_busy then
    if egress_ready then
      c := out_ctx;
      p := old_ctx[c].chunks[old_ctx[c].expect / SLOTS];
      k := old_ctx[c].expect % SLOTS;
      assert old_slots[p][k].state = ARRIVED & old_slots[p][k].ctx = c
             & old_slots[p][k].seq = old_ctx[c].expect "released cell changed under egress";
      slots[p][k].state := RELEASED;
      ctx[c].expect := old_ctx[c].expect + 1;
      out_busy := false;
      undefine out_ctx;
    end;
  else
    for d: ctx_t do
      if !out_busy & has_head(d) then
        p := old_ctx[d].chunks[old_ctx[d].expect / SLOTS];
        k := old_ctx[d].expect % SLOTS;
        if old_slots[p][k].state = ARRIVED & egress_ready then
          assert old_slots[p][k].ctx = d & old_slots[p][k].seq = old_ctx[d].expect
            "cell released out of order or from another flow";
          out_busy := true;
          out_ctx := d;
        elsif old_slots[p][k].state = LOST then
          -- a lost cell is stepped over, and counted in the design
          ctx[d].expect := old_ctx[d].expect + 1;
        end;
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
