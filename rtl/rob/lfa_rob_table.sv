// Chunk table, slot states, expected slots and ready bits of lfa_rob. These are the flop tables
// that the arbiter, the sweep and the header check read in parallel. Each table collects the
// writes of every stage in one cycle and sits behind its own clock gate, opened by any request
// that writes it.

`include "lfa_assert.svh"

module lfa_rob_table
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                               clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    // header check and write streams
    input  logic                               accept_i,
    input  rslot_t                             accept_slot_i,
    input  logic         [     WR_STREAMS-1:0] complete_i,
    input  rslot_t       [     WR_STREAMS-1:0] complete_slot_i,
    input  ctx_t         [     WR_STREAMS-1:0] complete_ctx_i,
    // loss sweep and returned slots
    input  logic                               mark_i,
    input  rslot_t                             mark_slot_i,
    input  ctx_t                               mark_ctx_i,
    input  logic         [SLOTS_PER_CHUNK-1:0] ret_i,
    input  ctx_t                               ret_ctx_i,
    input  pchunk_t                            ret_pchunk_i,
    // release
    input  logic                               step_i,
    input  ctx_t                               step_ctx_i,
    input  rslot_t                             step_slot_i,
    input  logic                               next_valid_i,
    input  rslot_t                             next_slot_i,
    input  logic                               next_fresh_i,
    // chunk grant and free
    input  logic                               alloc_valid_i,
    input  chunk_alloc_t                       alloc_i,
    input  logic                               free_valid_i,
    input  pchunk_t                            free_pchunk_i,
    // restart flush
    input  logic                               flush_free_i,
    input  logic                               flush_reset_i,
    input  ctx_t                               flush_ctx_i,
    // tables
    output logic         [     ROB_CHUNKS-1:0] ct_valid_o,
    output ctx_t         [     ROB_CHUNKS-1:0] ct_ctx_o,
    output chunk_no_t    [     ROB_CHUNKS-1:0] ct_chunk_o,
    output slot_state_e  [      ROB_SLOTS-1:0] state_o,
    output logic         [      ROB_SLOTS-1:0] expect_o,
    output logic         [        NUM_CTX-1:0] ready_o,
    output logic         [        NUM_CTX-1:0] head_missing_o
);

  logic [ROB_CHUNKS-1:0] ct_valid_q, ct_valid_d;
  ctx_t [ROB_CHUNKS-1:0] ct_ctx_q, ct_ctx_d;
  chunk_no_t [ROB_CHUNKS-1:0] ct_chunk_q, ct_chunk_d;
  slot_state_e [ROB_SLOTS-1:0] state_q, state_d;
  logic [ROB_SLOTS-1:0] expect_q, expect_d;
  logic [NUM_CTX-1:0] ready_q, ready_d;
  logic [NUM_CTX-1:0] head_missing_q, head_missing_d;
  logic ready_next;

  // Slot states
  always_comb begin
    state_d = state_q;
    if (accept_i) begin
      state_d[accept_slot_i] = SLOT_FILLING;
    end
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (complete_i[w]) begin
        state_d[complete_slot_i[w]] = SLOT_ARRIVED;
      end
    end
    if (mark_i) begin
      state_d[mark_slot_i] = SLOT_LOST;
    end
    for (int i = 0; i < 4; i++) begin
      if (ret_i[i]) begin
        state_d[slot_of(ret_pchunk_i, 2'(i))] = SLOT_RETURNED;
      end
    end
    if (free_valid_i) begin
      for (int i = 0; i < 4; i++) begin
        state_d[slot_of(free_pchunk_i, 2'(i))] = SLOT_EMPTY;
      end
    end
  end

  // Chunk table, expected slots and missing heads
  always_comb begin
    ct_valid_d = ct_valid_q;
    ct_ctx_d = ct_ctx_q;
    ct_chunk_d = ct_chunk_q;
    expect_d = expect_q;
    head_missing_d = head_missing_q;
    if (free_valid_i) begin
      ct_valid_d[free_pchunk_i] = 1'b0;
      for (int i = 0; i < SLOTS_PER_CHUNK; i++) begin
        expect_d[slot_of(free_pchunk_i, 2'(i))] = 1'b0;
      end
    end
    if (step_i) begin
      expect_d[step_slot_i] = 1'b0;
      if (next_valid_i) begin
        expect_d[next_slot_i] = 1'b1;
      end else begin
        head_missing_d[step_ctx_i] = 1'b1;
      end
    end
    if (alloc_valid_i) begin
      ct_valid_d[alloc_i.pchunk] = 1'b1;
      ct_ctx_d[alloc_i.pchunk]   = alloc_i.ctx;
      ct_chunk_d[alloc_i.pchunk] = alloc_i.chunk_no;
      if (head_missing_q[alloc_i.ctx]) begin
        expect_d[slot_of(alloc_i.pchunk, 2'd0)] = 1'b1;
        head_missing_d[alloc_i.ctx] = 1'b0;
      end
    end
    if (flush_reset_i) begin
      head_missing_d[flush_ctx_i] = 1'b1;
    end
  end

  // Ready again after this cell: the next slot has already settled
  assign ready_next = next_valid_i && !next_fresh_i && slot_done(state_d[next_slot_i]);

  // Ready bits
  always_comb begin
    ready_d = ready_q;
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (complete_i[w] && expect_q[complete_slot_i[w]]) begin
        ready_d[complete_ctx_i[w]] = 1'b1;
      end
    end
    if (mark_i) begin
      ready_d[mark_ctx_i] = 1'b1;
    end
    if (|(ret_i & chunk_bits(expect_q, ret_pchunk_i))) begin
      ready_d[ret_ctx_i] = 1'b1;
    end
    if (step_i) begin
      ready_d[step_ctx_i] = ready_next;
    end
    if (flush_free_i || flush_reset_i) begin
      ready_d[flush_ctx_i] = 1'b0;
    end
  end

  // One gate per table, open on any request that writes it
  logic state_en;
  logic state_clk;
  logic table_en;
  logic table_clk;
  logic expect_en;
  logic expect_clk;
  logic ready_en;
  logic ready_clk;

  assign state_en = accept_i || (|complete_i) || mark_i || (|ret_i) || free_valid_i || !rst_ni;
  assign table_en = free_valid_i || alloc_valid_i || !rst_ni;
  assign expect_en = free_valid_i || step_i || alloc_valid_i || flush_reset_i || !rst_ni;
  assign ready_en = (|complete_i) || mark_i || (|ret_i) || step_i || flush_free_i ||
      flush_reset_i || !rst_ni;

  lfa_clk_gate u_state_gate (
      .clk_i    (clk_i),
      .en_i     (state_en),
      .test_en_i(1'b0),
      .gclk_o   (state_clk)
  );

  lfa_clk_gate u_table_gate (
      .clk_i    (clk_i),
      .en_i     (table_en),
      .test_en_i(1'b0),
      .gclk_o   (table_clk)
  );

  lfa_clk_gate u_expect_gate (
      .clk_i    (clk_i),
      .en_i     (expect_en),
      .test_en_i(1'b0),
      .gclk_o   (expect_clk)
  );

  lfa_clk_gate u_ready_gate (
      .clk_i    (clk_i),
      .en_i     (ready_en),
      .test_en_i(1'b0),
      .gclk_o   (ready_clk)
  );

  always_ff @(posedge state_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SLOT_EMPTY};
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge table_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_valid_q <= '0;
      ct_ctx_q   <= '0;
      ct_chunk_q <= '0;
    end else begin
      ct_valid_q <= ct_valid_d;
      ct_ctx_q   <= ct_ctx_d;
      ct_chunk_q <= ct_chunk_d;
    end
  end

  always_ff @(posedge expect_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      head_missing_q <= '1;
    end else begin
      expect_q <= expect_d;
      head_missing_q <= head_missing_d;
    end
  end

  always_ff @(posedge ready_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_d;
    end
  end

  assign ct_valid_o = ct_valid_q;
  assign ct_ctx_o = ct_ctx_q;
  assign ct_chunk_o = ct_chunk_q;
  assign state_o = state_q;
  assign expect_o = expect_q;
  assign ready_o = ready_q;
  assign head_missing_o = head_missing_q;

  // Assertions
  `LFA_ASSERT(a_state_gate, !state_en |-> state_d == state_q, clk_i, rst_ni)
  `LFA_ASSERT(
      a_table_gate,
      !table_en |-> (ct_valid_d == ct_valid_q) && (ct_ctx_d == ct_ctx_q) && (ct_chunk_d == ct_chunk_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_expect_gate,
              !expect_en |-> (expect_d == expect_q) && (head_missing_d == head_missing_q), clk_i,
              rst_ni)
  `LFA_ASSERT(a_ready_gate, !ready_en |-> ready_d == ready_q, clk_i, rst_ni)

endmodule
