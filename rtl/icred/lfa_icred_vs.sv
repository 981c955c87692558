// VOQ_STATE output. Credit returns are built by the walker and queue in a small
// FIFO ahead of everything else. RESTART requests per destination come next, then
// VOQs flagged for a report; those are built from the live counters one cycle
// after the pick, so several triggers on one VOQ end up in a single message.

`include "lfa_assert.svh"

module lfa_icred_vs
  import lfa_pkg::*;
(
    input  logic                    clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                    enable_i,
    input  logic                    holdoff_done_i,
    input  logic    [  NUM_VOQ-1:0] vs_pend_i,
    input  logic    [NUM_NODES-1:0] rst_req_i,
    input  logic                    ret_push_i,
    input  vs_msg_t                 ret_msg_i,
    output logic                    ret_room_o,
    // selected VOQ and its counters
    output logic                    sel_valid_o,
    output voq_t                    sel_voq_o,
    input  seq_t                    sel_seq_i,
    input  seq_t                    sel_queued_i,
    input  epoch_t                  sel_epoch_i,
    input  logic                    sel_sync_i,
    input  logic                    sel_peer_en_i,
    // flags taken this cycle
    output logic                    take_o,
    output logic                    take_restart_o,
    output node_t                   take_node_o,
    output voq_t                    take_voq_o,
    // report built this cycle
    output logic                    built_o,
    output seq_t                    built_demand_o,
    output logic                    restart_sent_o,
    // ltx
    output logic                    vs_valid_o,
    input  logic                    vs_ready_i,
    output vs_msg_t                 vs_o
);

  localparam int unsigned RET_DEPTH = 2;
  localparam int unsigned RET_CNT_W = $clog2(RET_DEPTH + 1);

  logic ret_valid;
  logic ret_pop;
  vs_msg_t ret_head;
  logic [RET_CNT_W-1:0] ret_count;

  lfa_icred_fifo #(
      .DEPTH(RET_DEPTH),
      .WIDTH($bits(vs_msg_t))
  ) u_ret_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ret_push_i),
      .data_i (ret_msg_i),
      .pop_i  (ret_pop),
      .valid_o(ret_valid),
      .data_o (ret_head),
      .count_o(ret_count)
  );

  assign ret_room_o = ret_count < RET_CNT_W'(RET_DEPTH);

  // Pick a RESTART or a flagged VOQ
  logic  rst_found;
  node_t rst_node;
  node_t rst_last_q;
  logic  vsp_found;
  voq_t  vsp_voq;
  voq_t  vsp_last_q;
  logic  sel_valid_q;
  logic  sel_restart_q;
  voq_t  sel_voq_q;

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_rst_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rst_req_i),
      .last_i (rst_last_q),
      .valid_o(rst_found),
      .idx_o  (rst_node)
  );

  lfa_icred_rr #(
      .WIDTH(NUM_VOQ)
  ) u_vs_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (vs_pend_i),
      .last_i (vsp_last_q),
      .valid_o(vsp_found),
      .idx_o  (vsp_voq)
  );

  assign take_o = !sel_valid_q && (rst_found || vsp_found);
  assign take_restart_o = rst_found;
  assign take_node_o = rst_node;
  assign take_voq_o = vsp_voq;
  assign sel_valid_o = sel_valid_q;
  assign sel_voq_o = sel_voq_q;

  // Build; returns go first
  logic vs_valid_q;
  vs_msg_t vs_q;
  logic vs_free;
  logic build;
  logic build_ok;

  assign vs_free = !vs_valid_q || vs_ready_i;
  assign ret_pop = ret_valid && vs_free && enable_i;
  assign build = sel_valid_q && !ret_valid && vs_free && enable_i;
  assign build_ok = build && sel_peer_en_i &&
      (sel_restart_q ? !sel_sync_i && holdoff_done_i : sel_sync_i);
  assign built_o = build_ok && !sel_restart_q;
  assign built_demand_o = sel_seq_i + sel_queued_i;
  assign restart_sent_o = build_ok && sel_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q   <= 1'b0;
      sel_restart_q <= 1'b0;
      sel_voq_q     <= '0;
      rst_last_q    <= '0;
      vsp_last_q    <= '0;
      vs_valid_q    <= 1'b0;
      vs_q          <= '0;
    end else begin
      if (take_o) begin
        sel_valid_q   <= 1'b1;
        sel_restart_q <= rst_found;
        if (rst_found) begin
          sel_voq_q  <= voq_of(rst_node, 2'd3);
          rst_last_q <= rst_node;
        end else begin
          sel_voq_q  <= vsp_voq;
          vsp_last_q <= vsp_voq;
        end
      end else if (build) begin
        sel_valid_q <= 1'b0;
      end

      if (ret_pop) begin
        vs_valid_q <= 1'b1;
        vs_q       <= ret_head;
      end else if (build_ok) begin
        vs_valid_q <= 1'b1;
        vs_q <= '{
            peer: voq_node(sel_voq_q),
            cls: voq_class(sel_voq_q),
            epoch: sel_epoch_i,
            sent: sel_seq_i,
            demand: built_demand_o,
            skip: sel_seq_i,
            restart: sel_restart_q
        };
      end else if (vs_ready_i) begin
        vs_valid_q <= 1'b0;
      end
    end
  end

  assign vs_valid_o = vs_valid_q;
  assign vs_o = vs_q;

  `LFA_ASSERT_HANDSHAKE(a_vs_hs, vs_valid_o, vs_ready_i, vs_o, clk_i, rst_ni)
  `LFA_ASSERT(a_nothing_when_off, !enable_i |-> !build_ok && !ret_pop, clk_i, rst_ni)
  `LFA_ASSERT(a_restart_after_holdoff, restart_sent_o |-> holdoff_done_i, clk_i, rst_ni)
  `LFA_ASSERT(
      a_return_edges,
      (vs_valid_o && (vs_o.skip != vs_o.sent)) |-> (vs_o.sent[1:0] == 2'd0) && (vs_o.demand == vs_o.sent),
      clk_i, rst_ni)
  `LFA_COVER(c_return_stall, ret_push_i && !ret_room_o, clk_i, rst_ni)

endmodule
