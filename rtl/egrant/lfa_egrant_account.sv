// Account stage of the grant pipeline. It owns the per-context record {G, H} (grant edge and
// chunks held) and applies one event per cycle to it: a grant commit raises both, a chunk pass
// lowers H. The record is read in the cycle before, and the write of that cycle is forwarded
// because the RAM still returns the old word. Demand for the hungry bit of a commit comes from
// a copy of the VOQ_STATE demand table with the same forwarding.

`include "lfa_assert.svh"

module lfa_egrant_account
  import lfa_pkg::*;
#(
    parameter int unsigned STANDING_W = 3
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // record read, one cycle ahead of the event
    input  logic                                         pick_valid_i,
    input  ctx_t                                         pick_ctx_i,
    input  logic                                         pass_read_i,
    input  ctx_t                                         pass_read_ctx_i,
    // events
    input  logic                                         commit_valid_i,
    input  ctx_t                                         commit_ctx_i,
    input  logic                                         pass_valid_i,
    input  ctx_t                                         pass_ctx_i,
    // demand written by the VOQ_STATE stage, now and one cycle ago
    input  logic                                         vs_update_i,
    input  ctx_t                                         vs_ctx_i,
    input  seq_t                                         vs_demand_i,
    input  logic                                         vs_wr_valid_i,
    input  ctx_t                                         vs_wr_ctx_i,
    input  seq_t                                         vs_wr_demand_i,
    input  logic      [     NUM_CTX-1:0]                 sent_known_i,
    input  logic                                         clear_valid_i,
    input  node_t                                        clear_node_i,
    input  logic      [  STANDING_W-1:0]                 standing_i,
    // record write, now and one cycle ago
    output logic                                         acct_we_o,
    output ctx_t                                         acct_ctx_o,
    output chunk_no_t                                    acct_edge_o,
    output logic      [PCHUNK_CNT_W-1:0]                 acct_held_o,
    output logic                                         acct_wr_valid_o,
    output ctx_t                                         acct_wr_ctx_o,
    output chunk_no_t                                    acct_wr_edge_o,
    output logic      [PCHUNK_CNT_W-1:0]                 acct_wr_held_o,
    output logic      [     NUM_CTX-1:0]                 grant_known_o,
    // record before the event
    output chunk_no_t                                    edge_old_o,
    output logic      [PCHUNK_CNT_W-1:0]                 held_old_o,
    output logic                                         commit_hungry_o,
    // class 3 held per node, saturated
    output logic      [   NUM_NODES-1:0][STANDING_W-1:0] held3_o,
    // class 3 H has reached STANDING since the restart
    output logic      [   NUM_NODES-1:0]                 standing_full_o,
    // STANDING under which the class 3 chunks now held were counted
    output logic      [   NUM_NODES-1:0][STANDING_W-1:0] standing_held_o
);

  localparam int unsigned HELD_W = PCHUNK_CNT_W;
  localparam int unsigned REC_W = CHUNK_NO_W + HELD_W;
  localparam class_t TOP = class_t'(NUM_CLASSES - 1);

  localparam int unsigned HELD3_MAX = 2 ** STANDING_W - 1;

  typedef logic [HELD_W-1:0] held_t;

  logic stage_valid;
  ctx_t stage_ctx;
  logic [REC_W-1:0] record_rdata;
  logic read_q;
  ctx_t read_ctx_q;
  seq_t demand_rdata;
  seq_t commit_demand;

  logic acct_wr_valid_q;
  ctx_t acct_wr_ctx_q;
  chunk_no_t acct_wr_edge_q;
  held_t acct_wr_held_q;
  logic [NUM_CTX-1:0] grant_known_q;
  logic [NUM_NODES-1:0][STANDING_W-1:0] held3_q;
  logic [NUM_NODES-1:0] standing_full_q;
  logic [NUM_NODES-1:0][STANDING_W-1:0] standing_held_q;

  // Record port
  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(REC_W)
  ) u_record_ram (
      .clk_i  (clk_i),
      .we_i   (acct_we_o),
      .waddr_i(acct_ctx_o),
      .wdata_i({acct_edge_o, acct_held_o}),
      .re_i   (pass_read_i || pick_valid_i),
      .raddr_i(pass_read_i ? pass_read_ctx_i : pick_ctx_i),
      .rdata_o(record_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      read_ctx_q <= '0;
    end else begin
      read_q <= pass_read_i || pick_valid_i;
      if (pass_read_i || pick_valid_i) begin
        read_ctx_q <= pass_read_i ? pass_read_ctx_i : pick_ctx_i;
      end
    end
  end

  // Event and its record, newest copy first
  assign stage_valid = commit_valid_i || pass_valid_i;
  assign stage_ctx   = pass_valid_i ? pass_ctx_i : commit_ctx_i;

  always_comb begin
    if (acct_wr_valid_q && acct_wr_ctx_q == stage_ctx) begin
      edge_old_o = acct_wr_edge_q;
      held_old_o = acct_wr_held_q;
    end else if (grant_known_q[stage_ctx]) begin
      {edge_old_o, held_old_o} = record_rdata;
    end else begin
      edge_old_o = '0;
      held_old_o = '0;
    end
  end

  assign acct_we_o   = stage_valid;
  assign acct_ctx_o  = stage_ctx;
  assign acct_edge_o = commit_valid_i ? edge_old_o + 1'b1 : edge_old_o;
  assign acct_held_o = commit_valid_i ? held_old_o + 1'b1 : held_old_o - 1'b1;

  // Demand copy for the hungry bit of a commit
  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_demand_ram (
      .clk_i  (clk_i),
      .we_i   (vs_update_i),
      .waddr_i(vs_ctx_i),
      .wdata_i(vs_demand_i),
      .re_i   (pick_valid_i),
      .raddr_i(pick_ctx_i),
      .rdata_o(demand_rdata)
  );

  always_comb begin
    if (vs_update_i && vs_ctx_i == commit_ctx_i) begin
      commit_demand = vs_demand_i;
    end else if (vs_wr_valid_i && vs_wr_ctx_i == commit_ctx_i) begin
      commit_demand = vs_wr_demand_i;
    end else if (sent_known_i[commit_ctx_i]) begin
      commit_demand = demand_rdata;
    end else begin
      commit_demand = '0;
    end
  end

  assign commit_hungry_o = seq_lt({acct_edge_o, 2'b00}, commit_demand);

  // Forwarding register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acct_wr_valid_q <= 1'b0;
      acct_wr_ctx_q   <= '0;
      acct_wr_edge_q  <= '0;
      acct_wr_held_q  <= '0;
    end else begin
      acct_wr_valid_q <= acct_we_o;
      if (acct_we_o) begin
        acct_wr_ctx_q  <= acct_ctx_o;
        acct_wr_edge_q <= acct_edge_o;
        acct_wr_held_q <= acct_held_o;
      end
    end
  end

  // Known bits and class-3 chunks held, clocked on a write or a clear. A class-3 commit that
  // brings H to STANDING marks the standing credit as held in full, so a later standing grant
  // of the node only replaces a passed chunk. STANDING is copied per node only while the node
  // holds no class 3 chunk and none commits, so a chunk is passed under the value it was
  // committed under, even when software writes the register while chunks drain.
  logic [NUM_CTX-1:0] grant_known_d;
  logic [NUM_NODES-1:0][STANDING_W-1:0] held3_d;
  logic [NUM_NODES-1:0] standing_full_d;
  logic [NUM_NODES-1:0][STANDING_W-1:0] standing_held_d;
  logic [NUM_NODES-1:0] standing_copy;
  logic commit_top;
  logic known_en;
  logic known_clk;

  assign commit_top = commit_valid_i && voq_class(commit_ctx_i) == TOP;

  always_comb begin
    for (int n = 0; n < NUM_NODES; n++) begin
      standing_copy[n] = held3_q[n] == '0 && standing_held_q[n] != standing_i &&
          !(commit_top && voq_node(commit_ctx_i) == node_t'(n));
    end
  end

  always_comb begin
    grant_known_d = grant_known_q;
    held3_d = held3_q;
    standing_full_d = standing_full_q;
    standing_held_d = standing_held_q;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (standing_copy[n]) begin
        standing_held_d[n] = standing_i;
      end
    end
    if (acct_we_o) begin
      grant_known_d[acct_ctx_o] = 1'b1;
    end

    if (acct_we_o && voq_class(acct_ctx_o) == TOP) begin
      held3_d[voq_node(acct_ctx_o)] = (acct_held_o > held_t'(HELD3_MAX)) ? STANDING_W'(HELD3_MAX) :
          STANDING_W'(acct_held_o);
    end

    if (commit_top && acct_held_o >= held_t'(standing_i)) begin
      standing_full_d[voq_node(commit_ctx_i)] = 1'b1;
    end

    if (clear_valid_i) begin
      held3_d[clear_node_i] = '0;
      standing_full_d[clear_node_i] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        grant_known_d[voq_of(clear_node_i, class_t'(c))] = 1'b0;
      end
    end
  end

  assign known_en = acct_we_o || clear_valid_i || (|standing_copy) || !rst_ni;

  lfa_clk_gate u_known_gate (
      .clk_i    (clk_i),
      .en_i     (known_en),
      .test_en_i(1'b0),
      .gclk_o   (known_clk)
  );

  always_ff @(posedge known_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_known_q   <= '0;
      held3_q         <= '0;
      standing_full_q <= '0;
      standing_held_q <= '0;
    end else begin
      grant_known_q   <= grant_known_d;
      held3_q         <= held3_d;
      standing_full_q <= standing_full_d;
      standing_held_q <= standing_held_d;
    end
  end

  assign acct_wr_valid_o = acct_wr_valid_q;
  assign acct_wr_ctx_o   = acct_wr_ctx_q;
  assign acct_wr_edge_o  = acct_wr_edge_q;
  assign acct_wr_held_o  = acct_wr_held_q;
  assign grant_known_o   = grant_known_q;
  assign held3_o         = held3_q;
  assign standing_full_o = standing_full_q;
  assign standing_held_o = standing_held_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Last record written per context, to check the RAM and the forwarding against
  chunk_no_t [NUM_CTX-1:0] shadow_edge_q;
  held_t [NUM_CTX-1:0] shadow_held_q;
  seq_t [NUM_CTX-1:0] shadow_demand_q;
  logic record_match;
  logic demand_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_edge_q   <= '0;
      shadow_held_q   <= '0;
      shadow_demand_q <= '0;
    end else begin
      if (acct_we_o) begin
        shadow_edge_q[acct_ctx_o] <= acct_edge_o;
        shadow_held_q[acct_ctx_o] <= acct_held_o;
      end
      if (vs_update_i) begin
        shadow_demand_q[vs_ctx_i] <= vs_demand_i;
      end
      if (clear_valid_i) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          shadow_edge_q[voq_of(clear_node_i, class_t'(c))]   <= '0;
          shadow_held_q[voq_of(clear_node_i, class_t'(c))]   <= '0;
          shadow_demand_q[voq_of(clear_node_i, class_t'(c))] <= '0;
        end
      end
    end
  end

  assign record_match = edge_old_o == shadow_edge_q[stage_ctx] &&
      held_old_o == shadow_held_q[stage_ctx];
  assign demand_match = commit_demand == ((vs_update_i && vs_ctx_i == commit_ctx_i) ? vs_demand_i :
      shadow_demand_q[commit_ctx_i]);
`endif

  // verilator lint_off SYNCASYNCNET
  `LFA_ASSERT(
      a_known_gate,
      !known_en |-> (grant_known_d == grant_known_q) && (held3_d == held3_q) && (standing_full_d == standing_full_q) && (standing_held_d == standing_held_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_acct_single, !(commit_valid_i && pass_valid_i), clk_i, rst_ni)
  `LFA_ASSERT(a_acct_read, stage_valid |-> read_q && read_ctx_q == stage_ctx, clk_i, rst_ni)
  `LFA_ASSERT(a_acct_forward, stage_valid |-> record_match, clk_i, rst_ni)
  `LFA_ASSERT(a_acct_demand_forward, commit_valid_i |-> demand_match, clk_i, rst_ni)
  `LFA_ASSERT(a_acct_pass_held, pass_valid_i |-> held_old_o != '0, clk_i, rst_ni)
  `LFA_ASSERT(a_acct_held_range, acct_we_o |-> acct_held_o <= held_t'(ROB_CHUNKS), clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET
  `LFA_COVER(c_acct_forward, stage_valid && acct_wr_valid_q && acct_wr_ctx_q == stage_ctx, clk_i,
             rst_ni)
  `LFA_COVER(c_acct_demand_now, commit_valid_i && vs_update_i && vs_ctx_i == commit_ctx_i, clk_i,
             rst_ni)
  `LFA_COVER(c_acct_demand_forward, commit_valid_i && vs_wr_valid_i && vs_wr_ctx_i == commit_ctx_i,
             clk_i, rst_ni)

endmodule
