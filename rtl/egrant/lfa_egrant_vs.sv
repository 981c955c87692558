// VOQ_STATE stages. The accept cycle reads the context's {sent, D} record and its copy of G,
// and the next cycle keeps the larger edges, writes the record, works out the hungry bit and
// passes the sent edge and returned range to rob. Writes of the cycle before and commits of
// the same cycle are forwarded, because the RAMs return the word as it was at the read.

`include "lfa_assert.svh"

module lfa_egrant_vs
  import lfa_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    vs_accept_i,
    input  vs_msg_t                 vs_i,
    output logic                    vs1_valid_o,
    output vs_msg_t                 vs1_o,
    output ctx_t                    vs1_ctx_o,
    input  logic                    vs_update_i,
    input  logic      [NUM_CTX-1:0] sent_known_i,
    input  logic      [NUM_CTX-1:0] grant_known_i,
    // grant edge written by the account stage, now and one cycle ago
    input  logic                    acct_we_i,
    input  ctx_t                    acct_ctx_i,
    input  chunk_no_t               acct_edge_i,
    input  logic                    acct_wr_valid_i,
    input  ctx_t                    acct_wr_ctx_i,
    input  chunk_no_t               acct_wr_edge_i,
    // results
    output seq_t                    demand_new_o,
    output seq_t                    sent_new_o,
    output logic                    hungry_o,
    output logic                    vs_wr_valid_o,
    output ctx_t                    vs_wr_ctx_o,
    output seq_t                    vs_wr_demand_o,
    output logic                    edge_valid_o,
    output rob_edge_t               edge_o
);

  logic vs1_valid_q;
  vs_msg_t vs1_q;
  ctx_t vs1_ctx;
  ctx_t accept_ctx;
  logic [2*SEQ_W-1:0] record_rdata;
  chunk_no_t edge_rdata;
  seq_t sent_stored;
  seq_t demand_stored;
  chunk_no_t grant_edge_now;
  logic vs_newer;
  seq_t sent_new;
  seq_t skip_new;

  logic vs_wr_valid_q;
  ctx_t vs_wr_ctx_q;
  seq_t vs_wr_sent_q;
  seq_t vs_wr_demand_q;

  assign accept_ctx = voq_of(vs_i.peer, vs_i.cls);

  // Message and write registers, clocked only when loaded
  logic vs1_clk;
  logic wr_clk;

  lfa_clk_gate u_vs1_gate (
      .clk_i    (clk_i),
      .en_i     (vs_accept_i || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (vs1_clk)
  );

  lfa_clk_gate u_wr_gate (
      .clk_i    (clk_i),
      .en_i     (vs_update_i || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (wr_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs1_valid_q <= 1'b0;
    end else begin
      vs1_valid_q <= vs_accept_i;
    end
  end

  always_ff @(posedge vs1_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vs1_q <= '0;
    end else if (vs_accept_i) begin
      vs1_q <= vs_i;
    end
  end

  assign vs1_ctx = voq_of(vs1_q.peer, vs1_q.cls);

  // Sent and demand edges
  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(2 * SEQ_W)
  ) u_vs_ram (
      .clk_i  (clk_i),
      .we_i   (vs_update_i),
      .waddr_i(vs1_ctx),
      .wdata_i({sent_new, demand_new_o}),
      .re_i   (vs_accept_i),
      .raddr_i(accept_ctx),
      .rdata_o(record_rdata)
  );

  // Copy of the grant edge
  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CHUNK_NO_W)
  ) u_vs_edge_ram (
      .clk_i  (clk_i),
      .we_i   (acct_we_i),
      .waddr_i(acct_ctx_i),
      .wdata_i(acct_edge_i),
      .re_i   (vs_accept_i),
      .raddr_i(accept_ctx),
      .rdata_o(edge_rdata)
  );

  always_comb begin
    if (vs_wr_valid_q && vs_wr_ctx_q == vs1_ctx) begin
      sent_stored   = vs_wr_sent_q;
      demand_stored = vs_wr_demand_q;
    end else if (sent_known_i[vs1_ctx]) begin
      {sent_stored, demand_stored} = record_rdata;
    end else begin
      sent_stored   = '0;
      demand_stored = '0;
    end

    if (acct_we_i && acct_ctx_i == vs1_ctx) begin
      grant_edge_now = acct_edge_i;
    end else if (acct_wr_valid_i && acct_wr_ctx_i == vs1_ctx) begin
      grant_edge_now = acct_wr_edge_i;
    end else if (grant_known_i[vs1_ctx]) begin
      grant_edge_now = edge_rdata;
    end else begin
      grant_edge_now = '0;
    end
  end

  assign vs_newer = !sent_known_i[vs1_ctx] || !seq_lt(vs1_q.sent, sent_stored);
  assign sent_new = vs_newer ? vs1_q.sent : sent_stored;
  // A late VOQ_STATE returns nothing, because its range may hold cells sent since
  assign skip_new = vs_newer ? vs1_q.skip : sent_new;
  assign demand_new_o = seq_lt(demand_stored, vs1_q.demand) ? vs1_q.demand : demand_stored;
  assign hungry_o = seq_lt({grant_edge_now, 2'b00}, demand_new_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_wr_valid_q <= 1'b0;
      edge_valid_o  <= 1'b0;
    end else begin
      vs_wr_valid_q <= vs_update_i;
      edge_valid_o  <= vs_update_i;
    end
  end

  always_ff @(posedge wr_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_wr_ctx_q    <= '0;
      vs_wr_sent_q   <= '0;
      vs_wr_demand_q <= '0;
      edge_o         <= '0;
    end else if (vs_update_i) begin
      vs_wr_ctx_q    <= vs1_ctx;
      vs_wr_sent_q   <= sent_new;
      vs_wr_demand_q <= demand_new_o;
      edge_o.ctx     <= vs1_ctx;
      edge_o.sent    <= sent_new;
      edge_o.skip    <= skip_new;
    end
  end

  assign sent_new_o     = sent_new;
  assign vs1_valid_o    = vs1_valid_q;
  assign vs1_o          = vs1_q;
  assign vs1_ctx_o      = vs1_ctx;
  assign vs_wr_valid_o  = vs_wr_valid_q;
  assign vs_wr_ctx_o    = vs_wr_ctx_q;
  assign vs_wr_demand_o = vs_wr_demand_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Last words written per context, to check the RAMs and the forwarding against
  seq_t [NUM_CTX-1:0] shadow_sent_q;
  seq_t [NUM_CTX-1:0] shadow_demand_q;
  chunk_no_t [NUM_CTX-1:0] shadow_edge_q;
  logic vs_match;
  logic edge_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_sent_q   <= '0;
      shadow_demand_q <= '0;
      shadow_edge_q   <= '0;
    end else begin
      if (vs_update_i) begin
        shadow_sent_q[vs1_ctx]   <= sent_new;
        shadow_demand_q[vs1_ctx] <= demand_new_o;
      end
      if (acct_we_i) begin
        shadow_edge_q[acct_ctx_i] <= acct_edge_i;
      end
    end
  end

  assign vs_match = !sent_known_i[vs1_ctx] ||
      (sent_stored == shadow_sent_q[vs1_ctx] && demand_stored == shadow_demand_q[vs1_ctx]);
  assign edge_match = grant_edge_now == ((acct_we_i && acct_ctx_i == vs1_ctx) ? acct_edge_i :
      grant_known_i[vs1_ctx] ? shadow_edge_q[vs1_ctx] : '0);
`endif

  // verilator lint_off SYNCASYNCNET
  `LFA_ASSERT(a_vs_forward, vs1_valid_q |-> vs_match, clk_i, rst_ni)
  `LFA_ASSERT(a_vs_edge_forward, vs1_valid_q |-> edge_match, clk_i, rst_ni)
  `LFA_ASSERT(a_vs_update_valid, vs_update_i |-> vs1_valid_q, clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET
  `LFA_COVER(c_vs_forward, vs1_valid_q && vs_wr_valid_q && vs_wr_ctx_q == vs1_ctx, clk_i, rst_ni)
  `LFA_COVER(c_vs_edge_now, vs1_valid_q && acct_we_i && acct_ctx_i == vs1_ctx, clk_i, rst_ni)
  `LFA_COVER(c_vs_edge_forward, vs1_valid_q && acct_wr_valid_i && acct_wr_ctx_i == vs1_ctx, clk_i,
             rst_ni)

endmodule
