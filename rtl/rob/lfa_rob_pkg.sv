// Types shared by the lfa_rob submodules

package lfa_rob_pkg;

  import lfa_pkg::*;

  typedef logic [ROB_SLOT_W-1:0] rslot_t;
  typedef logic [10:0] used_bytes_t;

  // Slot life cycle
  typedef enum logic [2:0] {
    SLOT_EMPTY    = 3'd0,
    SLOT_FILLING  = 3'd1,
    SLOT_ARRIVED  = 3'd2,
    SLOT_LOST     = 3'd3,
    SLOT_RETURNED = 3'd4
  } slot_state_e;

  // Write streams: beats waiting for the cell memory, and header check results
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic [HOST_W-1:0] data;
  } arrive_beat_t;

  typedef struct packed {
    logic                  accept;
    rslot_t                slot;
    logic [BEAT_IDX_W-1:0] final_beat;
    ctx_t                  ctx;
  } arrive_cell_t;

  // Restart flush
  typedef enum logic [2:0] {
    FL_IDLE  = 3'd0,
    FL_WAIT  = 3'd1,
    FL_OWN   = 3'd2,
    FL_SLOT  = 3'd3,
    FL_RESET = 3'd4,
    FL_DONE  = 3'd5
  } flush_e;

  // Header kept per slot for release
  typedef struct packed {
    logic [LEN_W-1:0] len_m1;
    logic             first;
    logic             last;
    logic             aborted;
  } slot_desc_t;

  // Egress queue entry: cell beats, a null beat, or nothing, and optionally a chunk free
  typedef enum logic [1:0] {
    OUT_NONE = 2'd0,
    OUT_DATA = 2'd1,
    OUT_NULL = 2'd2
  } out_op_e;

  typedef struct packed {
    out_op_e          op;
    rslot_t           slot;
    logic [LEN_W-1:0] len_m1;
    logic             last;
    logic             cut;
    class_t           cls;
    node_t            src;
    logic             free;
    ctx_t             free_ctx;
    pchunk_t          free_pchunk;
  } out_entry_t;

  // Chunk table match
  typedef struct packed {
    logic    hit;
    pchunk_t pchunk;
  } cam_t;

  // Loss sweep record per chunk: the slot it waits on and since when
  typedef struct packed {
    logic [1:0] wait_index;
    timer_t     since;
  } stamp_t;

  // Write of one entry of a per-context table
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    seq_t value;
  } ctx_write_t;

  // Egress beat on its way to the host port
  typedef struct packed {
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              cut;
    logic              null_beat;
    class_t            cls;
    node_t             src;
  } beat_meta_t;

  typedef struct packed {
    logic [HOST_W-1:0] data;
    beat_meta_t        meta;
  } out_beat_t;

  function automatic logic slot_done(slot_state_e state);
    return state == SLOT_ARRIVED || state == SLOT_LOST || state == SLOT_RETURNED;
  endfunction

  function automatic rslot_t slot_of(pchunk_t pchunk, logic [1:0] index);
    return {pchunk, index};
  endfunction

  function automatic seq_t seq_max(seq_t a, seq_t b);
    return seq_lt(a, b) ? b : a;
  endfunction

  // Chunk table match; at most one entry can hold a (context, chunk number) pair
  function automatic cam_t cam_lookup(logic [ROB_CHUNKS-1:0] valid, ctx_t [ROB_CHUNKS-1:0] ctxs,
                                      chunk_no_t [ROB_CHUNKS-1:0] chunks, ctx_t ctx,
                                      chunk_no_t chunk);
    cam_t result;
    result = '0;
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      if (valid[p] && ctxs[p] == ctx && chunks[p] == chunk) begin
        result.hit = 1'b1;
        result.pchunk = result.pchunk | pchunk_t'(p);
      end
    end
    return result;
  endfunction

  function automatic logic cam_hit(logic [ROB_CHUNKS-1:0] valid, ctx_t [ROB_CHUNKS-1:0] ctxs,
                                   chunk_no_t [ROB_CHUNKS-1:0] chunks, ctx_t ctx, chunk_no_t chunk);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      hit = hit | (valid[p] && ctxs[p] == ctx && chunks[p] == chunk);
    end
    return hit;
  endfunction

  // The four bits of one chunk in a per-slot bitmap
  function automatic logic [SLOTS_PER_CHUNK-1:0] chunk_bits(logic [ROB_SLOTS-1:0] bits,
                                                            pchunk_t pchunk);
    logic [SLOTS_PER_CHUNK-1:0] result;
    for (int i = 0; i < SLOTS_PER_CHUNK; i++) begin
      result[i] = bits[slot_of(pchunk, 2'(i))];
    end
    return result;
  endfunction

  // Index of the expected slot in a chunk's four bits of the expected-slot map
  function automatic logic [1:0] expect_index(logic [SLOTS_PER_CHUNK-1:0] bits);
    logic [1:0] index;
    index = '0;
    for (int i = 0; i < SLOTS_PER_CHUNK; i++) begin
      if (bits[i]) begin
        index = index | 2'(i);
      end
    end
    return index;
  endfunction

endpackage
