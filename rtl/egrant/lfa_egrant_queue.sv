// GRANT queue to ltx with one pending bit per context, coalesced because G is cumulative.
// A select reads the context's grant edge from a copy of the G table, the message is built
// in the next cycle, with the sent edge held for the context from a copy of the VOQ_STATE
// record, and goes to the output register, or to a skid register while ltx holds the output. A new select is made only when the skid register is sure to be free.

`include "lfa_assert.svh"

module lfa_egrant_queue
  import lfa_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic       [NUM_NODES-1:0] peer_mask_i,
    input  timer_t                     guard_time_i,
    input  logic       [          2:0] standing_i,
    input  logic       [NUM_NODES-1:0] node_en_i,
    input  logic       [NUM_NODES-1:0] node_live_i,
    input  logic       [NUM_NODES-1:0] node_wait_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    // pending sets
    input  logic                       answer_valid_i,
    input  ctx_t                       answer_ctx_i,
    input  seq_t                       answer_sent_i,
    input  logic       [  NUM_CTX-1:0] sent_known_i,
    input  logic                       commit_valid_i,
    input  ctx_t                       commit_ctx_i,
    input  logic       [NUM_NODES-1:0] ack_set_i,
    input  logic       [NUM_NODES-1:0] restart_set_i,
    // grant edge written by the account stage, now and one cycle ago
    input  logic       [  NUM_CTX-1:0] grant_known_i,
    input  logic                       acct_we_i,
    input  ctx_t                       acct_ctx_i,
    input  chunk_no_t                  acct_edge_i,
    input  logic                       acct_wr_valid_i,
    input  ctx_t                       acct_wr_ctx_i,
    input  chunk_no_t                  acct_wr_edge_i,
    // to ltx
    output logic                       grant_valid_o,
    input  logic                       grant_ready_i,
    output grant_msg_t                 grant_o
);

  logic [NUM_NODES-1:0] ack_q;
  logic [NUM_NODES-1:0] restart_q;
  logic [NUM_CTX-1:0] ctx_q;
  logic [NUM_CTX-1:0] ctx_live;
  logic [NUM_NODES-1:0] peer_on;
  logic [NUM_CTX-1:0] ctx_on;

  logic ack_valid;
  node_t ack_node;
  logic restart_valid;
  node_t restart_node;
  logic ctx_valid;
  ctx_t ctx_pick;

  logic select;
  logic load_ack;
  logic load_restart;
  logic load_ctx;
  ctx_t select_ctx;
  chunk_no_t edge_rdata;
  chunk_no_t edge_now;
  seq_t sent_rdata;
  seq_t sent_now;
  logic sent_fwd_q;
  seq_t sent_fwd_data_q;
  grant_msg_t msg;
  logic out_free;

  logic read_valid_q;
  logic read_ack_q;
  logic read_restart_q;
  node_t read_node_q;
  ctx_t read_ctx_q;
  logic skid_valid_q;
  grant_msg_t skid_q;
  logic read_keep;
  logic skid_keep;
  logic out_keep;

  // Peers enabled in the registers of this cycle. The node flags follow a cycle later.
  assign peer_on = {NUM_NODES{enable_i}} & peer_mask_i;

  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      ctx_live[i] = node_live_i[voq_node(ctx_t'(i))];
      ctx_on[i]   = ctx_live[i] && peer_on[voq_node(ctx_t'(i))];
    end
  end

  // ACK first, then RESTART requests, then grant edges
  lfa_egrant_rr #(
      .WIDTH(NUM_NODES)
  ) u_ack_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ack_q & peer_on),
      .advance_i(load_ack),
      .valid_o  (ack_valid),
      .idx_o    (ack_node)
  );

  lfa_egrant_rr #(
      .WIDTH(NUM_NODES)
  ) u_restart_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (restart_q & peer_on),
      .advance_i(load_restart),
      .valid_o  (restart_valid),
      .idx_o    (restart_node)
  );

  lfa_egrant_rr #(
      .WIDTH(NUM_CTX)
  ) u_ctx_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ctx_q & ctx_on),
      .advance_i(load_ctx),
      .valid_o  (ctx_valid),
      .idx_o    (ctx_pick)
  );

  // A message for a peer that software has disabled is dropped wherever it waits. ltx takes
  // none from the first cycle of the change, so the output may drop its valid a cycle later.
  assign read_keep = read_valid_q && peer_on[read_node_q];
  assign skid_keep = skid_valid_q && peer_on[skid_q.peer];
  assign out_keep = grant_valid_o && peer_on[grant_o.peer];

  // One message may wait in the read stage or the skid register, never both
  assign out_free = !out_keep || grant_ready_i;
  assign select = (ack_valid || restart_valid || ctx_valid) &&
      ((!read_valid_q && !skid_valid_q) || ((read_valid_q ^ skid_valid_q) && out_free));
  assign load_ack = select && ack_valid;
  assign load_restart = select && !ack_valid && restart_valid;
  assign load_ctx = select && !ack_valid && !restart_valid;

  assign select_ctx = ack_valid ? voq_of(ack_node, class_t'(3)) : ctx_pick;

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CHUNK_NO_W)
  ) u_queue_edge_ram (
      .clk_i  (clk_i),
      .we_i   (acct_we_i),
      .waddr_i(acct_ctx_i),
      .wdata_i(acct_edge_i),
      .re_i   (select),
      .raddr_i(select_ctx),
      .rdata_o(edge_rdata)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_queue_sent_ram (
      .clk_i  (clk_i),
      .we_i   (answer_valid_i),
      .waddr_i(answer_ctx_i),
      .wdata_i(answer_sent_i),
      .re_i   (select),
      .raddr_i(select_ctx),
      .rdata_o(sent_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      read_ack_q      <= 1'b0;
      read_restart_q  <= 1'b0;
      read_node_q     <= '0;
      read_ctx_q      <= '0;
      sent_fwd_q      <= 1'b0;
      sent_fwd_data_q <= '0;
    end else begin
      read_valid_q <= select;
      if (select) begin
        read_ack_q      <= load_ack;
        read_restart_q  <= load_restart;
        read_node_q     <= load_ack ? ack_node : load_restart ? restart_node : voq_node(ctx_pick);
        read_ctx_q      <= select_ctx;
        sent_fwd_q      <= answer_valid_i && (answer_ctx_i == select_ctx);
        sent_fwd_data_q <= answer_sent_i;
      end
    end
  end

  // The VOQ_STATE updates of the select and build cycles are not in the RAM word yet
  always_comb begin
    if (answer_valid_i && answer_ctx_i == read_ctx_q) begin
      sent_now = answer_sent_i;
    end else if (!sent_known_i[read_ctx_q]) begin
      sent_now = '0;
    end else if (sent_fwd_q) begin
      sent_now = sent_fwd_data_q;
    end else begin
      sent_now = sent_rdata;
    end
  end

  // The commit of the select cycle is not in the RAM word yet
  always_comb begin
    if (acct_we_i && acct_ctx_i == read_ctx_q) begin
      edge_now = acct_edge_i;
    end else if (acct_wr_valid_i && acct_wr_ctx_i == read_ctx_q) begin
      edge_now = acct_wr_edge_i;
    end else if (grant_known_i[read_ctx_q]) begin
      edge_now = edge_rdata;
    end else begin
      edge_now = '0;
    end
  end

  // Message build
  always_comb begin
    msg = '0;
    msg.peer = read_node_q;
    if (read_ack_q) begin
      msg.cls         = class_t'(3);
      msg.epoch       = epoch_i[read_node_q];
      msg.grant_edge  = edge_now;
      msg.sent_edge   = seq_t'(standing_i);
      msg.restart_ack = 1'b1;
    end else if (read_restart_q) begin
      msg.cls        = class_t'(3);
      msg.grant_edge = chunk_no_t'(guard_time_i >> $bits(seq_t));
      msg.sent_edge  = seq_t'(guard_time_i);
      msg.restart    = 1'b1;
    end else begin
      msg.cls        = voq_class(read_ctx_q);
      msg.epoch      = epoch_i[read_node_q];
      msg.grant_edge = edge_now;
      msg.sent_edge  = sent_now;
    end
  end

  // Output and skid registers, clocked only when a message moves
  logic out_clk;

  lfa_clk_gate u_out_gate (
      .clk_i    (clk_i),
      .en_i     (skid_valid_q || read_valid_q || grant_valid_o || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (out_clk)
  );

  always_ff @(posedge out_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
      skid_valid_q  <= 1'b0;
      skid_q        <= '0;
    end else begin
      if (out_free) begin
        grant_valid_o <= skid_keep || read_keep;
        if (skid_keep) begin
          grant_o <= skid_q;
        end else if (read_keep) begin
          grant_o <= msg;
        end
      end

      if (read_keep && (skid_keep || !out_free)) begin
        skid_valid_q <= 1'b1;
        skid_q       <= msg;
      end else if (out_free || !skid_keep) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  // Pending bits, where a set in the cycle of a load wins. Besides the loads and
  // sets, the gate opens when a bit is held for a peer or context that has gone.
  logic [NUM_NODES-1:0] ack_d;
  logic [NUM_NODES-1:0] restart_d;
  logic [NUM_CTX-1:0] ctx_d;
  logic pend_en;
  logic pend_clk;

  always_comb begin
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
    ack_d     = (ack_d | ack_set_i) & node_en_i;
    restart_d = (restart_d | restart_set_i) & node_wait_i;
    ctx_d     = ctx_d & ctx_live;
  end

  assign pend_en = load_ack || load_restart || load_ctx || answer_valid_i || commit_valid_i ||
      (|ack_set_i) || (|restart_set_i) || (|(ack_q & ~node_en_i)) ||
      (|(restart_q & ~node_wait_i)) || (|(ctx_q & ~ctx_live)) || !rst_ni;

  lfa_clk_gate u_pend_gate (
      .clk_i    (clk_i),
      .en_i     (pend_en),
      .test_en_i(1'b0),
      .gclk_o   (pend_clk)
  );

  always_ff @(posedge pend_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q     <= '0;
      restart_q <= '0;
      ctx_q     <= '0;
    end else begin
      ack_q     <= ack_d;
      restart_q <= restart_d;
      ctx_q     <= ctx_d;
    end
  end

`ifndef SYNTHESIS
  // Last edge written per context, to check the RAM and the forwarding against
  chunk_no_t [NUM_CTX-1:0] shadow_edge_q;
  seq_t [NUM_CTX-1:0] shadow_sent_q;
  logic edge_match;
  logic sent_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_edge_q <= '0;
      shadow_sent_q <= '0;
    end else begin
      if (acct_we_i) begin
        shadow_edge_q[acct_ctx_i] <= acct_edge_i;
      end
      if (answer_valid_i) begin
        shadow_sent_q[answer_ctx_i] <= answer_sent_i;
      end
    end
  end

  assign sent_match = sent_now == ((answer_valid_i && answer_ctx_i == read_ctx_q) ? answer_sent_i :
      sent_known_i[read_ctx_q] ? shadow_sent_q[read_ctx_q] : '0);

  // Peers enabled in the cycle before
  logic [NUM_NODES-1:0] peer_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_on_q <= '0;
    end else begin
      peer_on_q <= peer_on;
    end
  end

  assign edge_match = edge_now == ((acct_we_i && acct_ctx_i == read_ctx_q) ? acct_edge_i :
      grant_known_i[read_ctx_q] ? shadow_edge_q[read_ctx_q] : '0);
`endif

  // verilator lint_off SYNCASYNCNET
  `LFA_ASSERT(a_queue_edge_forward, read_valid_q |-> edge_match, clk_i, rst_ni)
  `LFA_ASSERT(a_queue_sent_forward, read_valid_q |-> sent_match, clk_i, rst_ni)
  `LFA_ASSERT(a_queue_one_waiting, !(read_valid_q && skid_valid_q), clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET
  `LFA_ASSERT(a_pend_gate,
              !pend_en |-> (ack_d == ack_q) && (restart_d == restart_q) && (ctx_d == ctx_q), clk_i,
              rst_ni)
  // Valid and payload hold until ready, unless the peer is disabled
  `LFA_ASSERT_NEXT(a_queue_grant_hold, grant_valid_o && !grant_ready_i && peer_on[grant_o.peer],
                   grant_valid_o && $stable(grant_o), clk_i, rst_ni)
  `LFA_ASSERT(a_queue_grant_enabled, grant_valid_o |-> peer_on_q[grant_o.peer], clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_queue_valid_known, grant_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_queue_restart_epoch, (grant_valid_o && grant_o.restart) |-> (grant_o.epoch == '0),
              clk_i, rst_ni)
  `LFA_ASSERT(a_queue_flags_exclusive, grant_valid_o |-> !(grant_o.restart && grant_o.restart_ack),
              clk_i, rst_ni)
  `LFA_COVER(c_queue_backpressure, grant_valid_o && !grant_ready_i, clk_i, rst_ni)
  `LFA_COVER(c_queue_skid, skid_valid_q, clk_i, rst_ni)
  `LFA_COVER(c_queue_edge_now, read_valid_q && acct_we_i && acct_ctx_i == read_ctx_q, clk_i, rst_ni)

endmodule
