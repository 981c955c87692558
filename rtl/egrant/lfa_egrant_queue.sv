// GRANT queue to ltx with one pending bit per context, coalesced because G is cumulative

`include "lfa_assert.svh"

module lfa_egrant_queue
  import lfa_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic       [NUM_NODES-1:0] node_en_i,
    input  logic       [NUM_NODES-1:0] node_live_i,
    input  logic       [NUM_NODES-1:0] node_wait_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    // pending sets
    input  logic                       answer_valid_i,
    input  ctx_t                       answer_ctx_i,
    input  logic                       commit_valid_i,
    input  ctx_t                       commit_ctx_i,
    input  logic       [NUM_NODES-1:0] ack_set_i,
    input  logic       [NUM_NODES-1:0] restart_set_i,
    // grant edge lookup
    output ctx_t                       edge_ctx_o,
    input  chunk_no_t                  edge_i,
    // to ltx
    output logic                       grant_valid_o,
    input  logic                       grant_ready_i,
    output grant_msg_t                 grant_o
);

  logic [NUM_NODES-1:0] ack_q;
  logic [NUM_NODES-1:0] restart_q;
  logic [NUM_CTX-1:0] ctx_q;
  logic [NUM_CTX-1:0] ctx_live;

  logic ack_valid;
  node_t ack_node;
  logic restart_valid;
  node_t restart_node;
  logic ctx_valid;
  ctx_t ctx_pick;

  logic load;
  logic load_ack;
  logic load_restart;
  logic load_ctx;
  grant_msg_t msg;

  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      ctx_live[i] = node_live_i[voq_node(ctx_t'(i))];
    end
  end

  // ACK first, then RESTART requests, then grant edges
  lfa_egrant_rr #(
      .WIDTH(NUM_NODES)
  ) u_ack_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ack_q),
      .advance_i(load_ack),
      .valid_o  (ack_valid),
      .idx_o    (ack_node)
  );

  lfa_egrant_rr #(
      .WIDTH(NUM_NODES)
  ) u_restart_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (restart_q),
      .advance_i(load_restart),
      .valid_o  (restart_valid),
      .idx_o    (restart_node)
  );

  lfa_egrant_rr #(
      .WIDTH(NUM_CTX)
  ) u_ctx_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ctx_q),
      .advance_i(load_ctx),
      .valid_o  (ctx_valid),
      .idx_o    (ctx_pick)
  );

  assign load = enable_i && (!grant_valid_o || grant_ready_i);
  assign load_ack = load && ack_valid;
  assign load_restart = load && !ack_valid && restart_valid;
  assign load_ctx = load && !ack_valid && !restart_valid && ctx_valid;

  assign edge_ctx_o = ack_valid ? voq_of(ack_node, class_t'(3)) : ctx_pick;

  // Message build
  always_comb begin
    msg = '0;
    if (ack_valid) begin
      msg.peer        = ack_node;
      msg.cls         = class_t'(3);
      msg.epoch       = epoch_i[ack_node];
      msg.grant_edge  = edge_i;
      msg.restart_ack = 1'b1;
    end else if (restart_valid) begin
      msg.peer    = restart_node;
      msg.cls     = class_t'(3);
      msg.epoch   = epoch_i[restart_node];
      msg.restart = 1'b1;
    end else begin
      msg.peer       = voq_node(ctx_pick);
      msg.cls        = voq_class(ctx_pick);
      msg.epoch      = epoch_i[voq_node(ctx_pick)];
      msg.grant_edge = edge_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
    end else if (load) begin
      grant_valid_o <= load_ack || load_restart || load_ctx;
      grant_o       <= msg;
    end else if (grant_ready_i) begin
      grant_valid_o <= 1'b0;
    end
  end

  // Pending bits, where a set in the cycle of a load wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q     <= '0;
      restart_q <= '0;
      ctx_q     <= '0;
    end else begin
      logic [NUM_NODES-1:0] ack_d;
      logic [NUM_NODES-1:0] restart_d;
      logic [  NUM_CTX-1:0] ctx_d;
      ack_d     = ack_q;
      restart_d = restart_q;
      ctx_d     = ctx_q;
      if (load_ack) begin
        ack_d[ack_node] = 1'b0;
      end
      if (load_restart) begin
        restart_d[restart_node] = 1'b0;
      end
      if (load_ctx) begin
        ctx_d[ctx_pick] = 1'b0;
      end
      if (answer_valid_i) begin
        ctx_d[answer_ctx_i] = 1'b1;
      end
      if (commit_valid_i) begin
        ctx_d[commit_ctx_i] = 1'b1;
      end
      ack_q     <= (ack_d | ack_set_i) & node_en_i;
      restart_q <= (restart_d | restart_set_i) & node_wait_i;
      ctx_q     <= ctx_d & ctx_live;
    end
  end

  `LFA_ASSERT_HANDSHAKE(a_queue_grant, grant_valid_o, grant_ready_i, grant_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_queue_valid_known, grant_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_queue_flags_exclusive, grant_valid_o |-> !(grant_o.restart && grant_o.restart_ack),
              clk_i, rst_ni)
  `LFA_COVER(c_queue_backpressure, grant_valid_o && !grant_ready_i, clk_i, rst_ni)

endmodule
