// Sent edges and returned sequence numbers from VOQ_STATE. E1 keeps the larger
// sent edge per context in a register file (read in the edge's arrival cycle,
// written in E1, with a second copy for the loss sweep) and matches the chunk
// of the returned range; E2 marks the returned slots that are still empty.

`include "lfa_assert.svh"

module lfa_rob_edge
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                         clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         edge_valid_i,
    input  rob_edge_t                    edge_i,
    input  logic        [ROB_CHUNKS-1:0] ct_valid_i,
    input  ctx_t        [ROB_CHUNKS-1:0] ct_ctx_i,
    input  chunk_no_t   [ROB_CHUNKS-1:0] ct_chunk_i,
    input  slot_state_e [ ROB_SLOTS-1:0] state_i,
    input  logic        [ NUM_NODES-1:0] pend_i,
    // header claiming a slot this cycle
    input  logic                         claim_i,
    input  rslot_t                       claim_slot_i,
    // evidence cleared by a flush
    input  logic                         clear_valid_i,
    input  ctx_t                         clear_ctx_i,
    // sweep read of the sent edge: context now, value next cycle
    input  ctx_t                         sweep_ctx_i,
    output seq_t                         sweep_evidence_o,
    // returned slots
    output logic        [           3:0] ret_o,
    output ctx_t                         ret_ctx_o,
    output pchunk_t                      ret_pchunk_o
);

  logic e1_valid_q;
  rob_edge_t e1_q;
  logic e1_live;
  cam_t e1_cam;
  logic [3:0] e1_mask;
  logic e2_valid_q;
  ctx_t e2_ctx_q;
  chunk_no_t e2_chunk_q;
  cam_t e2_cam_q;
  logic [3:0] e2_mask_q;
  logic e2_live;
  logic e2_hit;

  seq_t sent_read;
  seq_t sweep_read;
  seq_t e1_sent;
  ctx_write_t sent_write;
  ctx_write_t sent_fwd_q;
  // Reset and a flush set an entry's cleared flag, which makes it read as
  // zero until E1 writes it, so the table needs no initialisation
  logic [NUM_CTX-1:0] sent_clear_q;
  ctx_t sweep_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= edge_valid_i;
      e2_valid_q <= e1_valid_q;
    end
  end

  logic e1_clk;

  lfa_clk_gate u_e1_gate (
      .clk_i    (clk_i),
      .en_i     (edge_valid_i),
      .test_en_i(1'b0),
      .gclk_o   (e1_clk)
  );

  logic e2_clk;

  lfa_clk_gate u_e2_gate (
      .clk_i    (clk_i),
      .en_i     (e1_valid_q),
      .test_en_i(1'b0),
      .gclk_o   (e2_clk)
  );

  always_ff @(posedge e1_clk) begin
    if (edge_valid_i) begin
      e1_q <= edge_i;
    end
  end

  always_ff @(posedge e2_clk) begin
    if (e1_valid_q) begin
      e2_ctx_q   <= e1_q.ctx;
      e2_chunk_q <= e1_q.skip[SEQ_W-1:2];
      e2_cam_q   <= e1_cam;
      e2_mask_q  <= e1_mask;
    end
  end

  // Sent edge table
  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_sent (
      .clk_i  (clk_i),
      .we_i   (sent_write.valid),
      .waddr_i(sent_write.ctx),
      .wdata_i(sent_write.value),
      .re_i   (edge_valid_i),
      .raddr_i(edge_i.ctx),
      .rdata_o(sent_read)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_sent_sweep (
      .clk_i  (clk_i),
      .we_i   (sent_write.valid),
      .waddr_i(sent_write.ctx),
      .wdata_i(sent_write.value),
      .re_i   (1'b1),
      .raddr_i(sweep_ctx_i),
      .rdata_o(sweep_read)
  );

  assign e1_live = e1_valid_q && !pend_i[voq_node(e1_q.ctx)];

  always_comb begin
    if (sent_fwd_q.valid && sent_fwd_q.ctx == e1_q.ctx) begin
      e1_sent = sent_fwd_q.value;
    end else if (sent_clear_q[e1_q.ctx]) begin
      e1_sent = '0;
    end else begin
      e1_sent = sent_read;
    end
  end

  assign sent_write.valid = e1_live;
  assign sent_write.ctx   = e1_q.ctx;
  assign sent_write.value = seq_max(e1_sent, e1_q.sent);

  logic fwd_clk;

  lfa_clk_gate u_fwd_gate (
      .clk_i    (clk_i),
      .en_i     (sent_write.valid || sent_fwd_q.valid || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (fwd_clk)
  );

  always_ff @(posedge fwd_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_fwd_q <= '0;
    end else begin
      sent_fwd_q <= sent_write;
    end
  end

  // Sent edges read as zero after a clear until written
  logic [NUM_CTX-1:0] sent_clear_d;
  logic clear_en;
  logic clear_clk;

  always_comb begin
    sent_clear_d = sent_clear_q;
    if (sent_write.valid) begin
      sent_clear_d[sent_write.ctx] = 1'b0;
    end
    if (clear_valid_i) begin
      sent_clear_d[clear_ctx_i] = 1'b1;
    end
  end

  assign clear_en = sent_write.valid || clear_valid_i || !rst_ni;

  lfa_clk_gate u_clear_gate (
      .clk_i    (clk_i),
      .en_i     (clear_en),
      .test_en_i(1'b0),
      .gclk_o   (clear_clk)
  );

  always_ff @(posedge clear_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_clear_q <= '1;
    end else begin
      sent_clear_q <= sent_clear_d;
    end
  end

  `LFA_ASSERT(a_clear_gate, !clear_en |-> sent_clear_d == sent_clear_q, clk_i, rst_ni)

  always_ff @(posedge clk_i) begin
    sweep_ctx_q <= sweep_ctx_i;
  end

  always_comb begin
    if (sent_fwd_q.valid && sent_fwd_q.ctx == sweep_ctx_q) begin
      sweep_evidence_o = sent_fwd_q.value;
    end else if (sent_clear_q[sweep_ctx_q]) begin
      sweep_evidence_o = '0;
    end else begin
      sweep_evidence_o = sweep_read;
    end
  end

  // Returned range [skip, sent) inside one chunk
  always_comb begin
    e1_cam = cam_lookup(ct_valid_i, ct_ctx_i, ct_chunk_i, e1_q.ctx, e1_q.skip[SEQ_W-1:2]);
    for (int i = 0; i < 4; i++) begin
      e1_mask[i] = seq_lt(e1_q.skip, e1_q.sent) && (2'(i) >= e1_q.skip[1:0]) &&
          ((e1_q.sent[SEQ_W-1:2] != e1_q.skip[SEQ_W-1:2]) || (2'(i) < e1_q.sent[1:0]));
    end
  end

  assign e2_live = e2_valid_q && !pend_i[voq_node(e2_ctx_q)];
  assign e2_hit = e2_live && e2_cam_q.hit && ct_valid_i[e2_cam_q.pchunk]
      && ct_ctx_i[e2_cam_q.pchunk] == e2_ctx_q
      && ct_chunk_i[e2_cam_q.pchunk] == e2_chunk_q;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      ret_o[i] = e2_hit && e2_mask_q[i] && state_i[slot_of(e2_cam_q.pchunk, 2'(i))] == SLOT_EMPTY &&
          !(claim_i && claim_slot_i == slot_of(e2_cam_q.pchunk, 2'(i)));
    end
  end

  assign ret_ctx_o = e2_ctx_q;
  assign ret_pchunk_o = e2_cam_q.pchunk;

`ifndef SYNTHESIS
  // Reference copy of the sent edges, to check that the forwarding gives current values
  seq_t [NUM_CTX-1:0] sent_model_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_model_q <= '0;
    end else begin
      if (sent_write.valid) begin
        sent_model_q[sent_write.ctx] <= sent_write.value;
      end
      if (clear_valid_i) begin
        sent_model_q[clear_ctx_i] <= '0;
      end
    end
  end

  `LFA_ASSERT(a_sent_current, !e1_live || e1_sent == sent_model_q[e1_q.ctx], clk_i, rst_ni)
  `LFA_ASSERT(a_sweep_sent, sweep_evidence_o == sent_model_q[sweep_ctx_q], clk_i, rst_ni)
`endif

  `LFA_ASSERT(a_clear_no_edge,
              !(clear_valid_i && sent_write.valid && sent_write.ctx == clear_ctx_i), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_ret_known, ret_o, clk_i, rst_ni)

endmodule
