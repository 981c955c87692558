// Properties of lfa_rob, bound into the unit

`include "lfa_formal.svh"

module lfa_rob_props
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
#(
    parameter int unsigned RELEASE_BOUND = 160
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input cfg_t                                          cfg_i,
    input logic         [    WR_STREAMS-1:0]             rxs_valid_i,
    input logic         [    WR_STREAMS-1:0]             rxs_ready_o,
    input logic         [    WR_STREAMS-1:0]             rxs_sop_i,
    input logic         [    WR_STREAMS-1:0]             rxs_eop_i,
    input rx_cell_t     [    WR_STREAMS-1:0]             rxs_hdr_i,
    input logic         [    WR_STREAMS-1:0][HOST_W-1:0] rxs_data_i,
    input logic                                          alloc_valid_i,
    input chunk_alloc_t                                  alloc_i,
    input logic                                          free_valid_o,
    input chunk_free_t                                   free_o,
    input logic                                          edge_valid_i,
    input rob_edge_t                                     edge_i,
    input logic                                          flush_valid_i,
    input epoch_t       [     NUM_NODES-1:0]             peer_epoch_i,
    input logic         [     NUM_NODES-1:0]             peer_sync_i,
    input logic                                          m_axis_tvalid_o,
    input logic                                          m_axis_tready_i,
    input logic         [        HOST_W-1:0]             m_axis_tdata_o,
    input logic         [        KEEP_W-1:0]             m_axis_tkeep_o,
    input logic                                          m_axis_tlast_o,
    input logic         [CLASS_W+NODE_W-1:0]             m_axis_tid_o,
    input node_t                                         m_axis_tdest_o,
    input logic         [         CLASS_W:0]             m_axis_tuser_o,
    input rob_evt_t                                      evt_o,
    input rob_evt_t                                      evt_d,
    // named internal state
    input slot_state_e  [     ROB_SLOTS-1:0]             state_q,
    input logic         [    ROB_CHUNKS-1:0]             ct_valid_q,
    input ctx_t         [    ROB_CHUNKS-1:0]             ct_ctx_q,
    input chunk_no_t    [    ROB_CHUNKS-1:0]             ct_chunk_q,
    input logic         [       NUM_CTX-1:0]             ready_q,
    input logic         [   NUM_CLASSES-1:0]             own_valid,
    input node_t        [   NUM_CLASSES-1:0]             own_node,
    input logic                                          h_valid,
    input logic                                          h_accept,
    input rslot_t                                        h_slot,
    input logic                                          b_step,
    input ctx_t                                          b_ctx,
    input rslot_t                                        b_slot,
    input pchunk_t                                       b_pchunk,
    input seq_t                                          b_e,
    input slot_state_e                                   b_state,
    input logic                                          b_push,
    input out_entry_t                                    b_entry,
    input logic                                          sw_mark,
    input ctx_t                                          sw_ctx,
    input seq_t                                          sw_e,
    input rslot_t                                        sw_slot,
    input logic                                          fr_valid,
    input pchunk_t                                       fr_pchunk,
    input logic                                          fl_reset,
    input ctx_t                                          fl_ctx,
    input logic                                          fl_drop_cell,
    input cam_t                                          fl_chunk,
    input logic         [               1:0]             fl_index
);

  localparam int unsigned BEAT_CNT_W = BEAT_IDX_W + 1;

  logic cfg_ok;
  `LFA_CHECKER_LIVE
  `LFA_CHECKER_CFG_STATIC

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------

  logic [WR_STREAMS-1:0] rx_valid_q;
  logic [WR_STREAMS-1:0] rx_ready_q;
  logic [WR_STREAMS-1:0] rx_sop_q;
  logic [WR_STREAMS-1:0] rx_eop_q;
  rx_cell_t [WR_STREAMS-1:0] rx_hdr_q;
  logic [WR_STREAMS-1:0][HOST_W-1:0] rx_data_q;
  logic [WR_STREAMS-1:0] in_cell_q;
  logic [WR_STREAMS-1:0][BEAT_CNT_W-1:0] beats_left_q;
  logic [WR_STREAMS-1:0][BEAT_CNT_W-1:0] beats_now;

  logic [ROB_CHUNKS-1:0] owned_q;
  ctx_t [ROB_CHUNKS-1:0] owner_q;
  chunk_no_t [NUM_CTX-1:0] grant_q;
  seq_t [NUM_CTX-1:0] sent_q;

  logic [ROB_SLOTS-1:0] pending_q;
  seq_t [NUM_CTX-1:0] commits_q;
  logic drop_prev_q;

  logic out_valid_q;
  logic out_ready_q;
  logic [HOST_W-1:0] out_data_q;
  logic [KEEP_W-1:0] out_keep_q;
  logic out_last_q;
  logic [CLASS_W+NODE_W-1:0] out_id_q;
  node_t out_dest_q;
  logic [CLASS_W:0] out_user_q;

  logic [NUM_CTX-1:0][7:0] wait_q;
  logic [NUM_CTX-1:0] wait_on;

  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      beats_now[w] = rxs_sop_i[w] ? BEAT_CNT_W'((32'(rxs_hdr_i[w].len_m1) / BEAT_BYTES) + 1)
          : beats_left_q[w];
    end
  end

  // A context waits while its next cell is settled, egress is ready, it may use its class
  // and no class-3 context is ready ahead of it
  int unsigned top_ready;

  always_comb begin
    top_ready = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      top_ready += 32'(ready_q[voq_of(node_t'(n), 2'd3)]);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      class_t cls;
      node_t  node;
      logic   top_ahead;
      cls = voq_class(ctx_t'(c));
      node = voq_node(ctx_t'(c));
      top_ahead = top_ready > 32'(cls == 2'd3 && ready_q[c]);
      wait_on[c] = ready_q[c] && m_axis_tready_i && !top_ahead
          && (!own_valid[cls] || own_node[cls] == node);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= '0;
      rx_ready_q <= '0;
      rx_sop_q <= '0;
      rx_eop_q <= '0;
      rx_hdr_q <= '0;
      rx_data_q <= '0;
      in_cell_q <= '0;
      beats_left_q <= '0;
      owned_q <= '0;
      owner_q <= '0;
      grant_q <= '0;
      sent_q <= '0;
      pending_q <= '0;
      commits_q <= '0;
      drop_prev_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_ready_q <= 1'b0;
      out_data_q <= '0;
      out_keep_q <= '0;
      out_last_q <= 1'b0;
      out_id_q <= '0;
      out_dest_q <= '0;
      out_user_q <= '0;
      wait_q <= '0;
    end else begin
      // write streams
      rx_valid_q <= rxs_valid_i;
      rx_ready_q <= rxs_ready_o;
      rx_sop_q   <= rxs_sop_i;
      rx_eop_q   <= rxs_eop_i;
      rx_hdr_q   <= rxs_hdr_i;
      rx_data_q  <= rxs_data_i;
      for (int w = 0; w < WR_STREAMS; w++) begin
        if (rxs_valid_i[w] && rxs_ready_o[w]) begin
          in_cell_q[w] <= !rxs_eop_i[w];
          beats_left_q[w] <= beats_now[w] - BEAT_CNT_W'(1);
        end
      end

      // chunk ownership and grant edges
      if (free_valid_o) begin
        owned_q[free_o.pchunk] <= 1'b0;
      end
      if (alloc_valid_i) begin
        owned_q[alloc_i.pchunk] <= 1'b1;
        owner_q[alloc_i.pchunk] <= alloc_i.ctx;
        grant_q[alloc_i.ctx] <= alloc_i.chunk_no + chunk_no_t'(1);
      end
      if (edge_valid_i) begin
        sent_q[edge_i.ctx] <= edge_i.sent;
      end

      // accepted cells not yet settled at release
      if (h_accept) begin
        pending_q[h_slot] <= 1'b1;
      end
      if (b_step && b_state == SLOT_ARRIVED) begin
        pending_q[b_slot] <= 1'b0;
      end
      if (fl_drop_cell) begin
        pending_q[{fl_chunk.pchunk, fl_index}] <= 1'b0;
      end

      if (b_step) begin
        commits_q[b_ctx] <= commits_q[b_ctx] + seq_t'(1);
      end
      // a restart flush starts the context again from zero, which only the testbenches reach
      if (fl_reset) begin
        commits_q[fl_ctx] <= '0;
        grant_q[fl_ctx]   <= '0;
        sent_q[fl_ctx]    <= '0;
      end
      drop_prev_q <= h_valid && !h_accept;

      // egress port
      out_valid_q <= m_axis_tvalid_o;
      out_ready_q <= m_axis_tready_i;
      out_data_q <= m_axis_tdata_o;
      out_keep_q <= m_axis_tkeep_o;
      out_last_q <= m_axis_tlast_o;
      out_id_q <= m_axis_tid_o;
      out_dest_q <= m_axis_tdest_o;
      out_user_q <= m_axis_tuser_o;

      // release waits
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!wait_on[c] || !cfg_ok || (b_step && b_ctx == ctx_t'(c))) begin
          wait_q[c] <= '0;
        end else if (wait_q[c] != '1) begin
          wait_q[c] <= wait_q[c] + 8'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour contracts
  // ---------------------------------------------------------------------------


  // The proof leaves out the restart path, which the harness still drives
`ifdef FORMAL
  `LFA_ASSUME(m_no_flush, !flush_valid_i)
  `LFA_ASSUME(m_peers_synced, &peer_sync_i)
`endif
  assign cfg_ok = cfg_i.egress_weight[0] != '0 && cfg_i.egress_weight[1] != '0 &&
      cfg_i.egress_weight[2] != '0;
  `LFA_ASSUME_CFG(m_weights, cfg_ok)

  // lrx streams: handshake held, beats from sop to eop, beat count from the length
  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_stream
    `LFA_ASSUME(m_rxs_hold,
                !(rx_valid_q[w] && !rx_ready_q[w]) || (rxs_valid_i[w]
                && rxs_sop_i[w] == rx_sop_q[w] && rxs_eop_i[w] == rx_eop_q[w]
                && rxs_hdr_i[w] == rx_hdr_q[w] && rxs_data_i[w] == rx_data_q[w]))
    `LFA_ASSUME(m_rxs_sop, !rxs_valid_i[w] || (rxs_sop_i[w] == !in_cell_q[w]))
    `LFA_ASSUME(m_rxs_eop, !rxs_valid_i[w] || (rxs_eop_i[w] == (beats_now[w] == BEAT_CNT_W'(1))))
  end

  // egrant: a free physical chunk, chunk numbers in order per context, edges within the grant
  `LFA_ASSUME(m_alloc_free_chunk, !alloc_valid_i || !owned_q[alloc_i.pchunk])
  `LFA_ASSUME(m_alloc_not_freeing,
              !alloc_valid_i || !free_valid_o || free_o.pchunk != alloc_i.pchunk)
  `LFA_ASSUME(m_alloc_in_order, !alloc_valid_i || alloc_i.chunk_no == grant_q[alloc_i.ctx])
  // The rob unit testbench also races an edge ahead of the allocation it covers
`ifndef LFA_TB_ROB_UNIT
  `LFA_ASSUME(m_edge_granted, !edge_valid_i || !seq_lt({grant_q[edge_i.ctx], 2'b00}, edge_i.sent))
`endif
  `LFA_ASSUME(m_edge_grows, !edge_valid_i || !seq_lt(edge_i.sent, sent_q[edge_i.ctx]))
  `LFA_ASSUME(m_edge_skip, !edge_valid_i || (!seq_lt(edge_i.sent, edge_i.skip
              ) && (edge_i.sent - edge_i.skip) <= seq_t'(SLOTS_PER_CHUNK)))

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // in-order release: every commit is of the next number, counted from zero
  `LFA_PROVE(p_rob_expected_steps, !b_step || b_e == commits_q[b_ctx])
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    `LFA_PROVE_IF(p_rob_release_bound, cfg_ok, wait_q[c] < 8'(RELEASE_BOUND))
  end

  `LFA_PROVE(
      p_rob_release_own_slot,
      !b_step || (ct_valid_q[b_pchunk] && ct_ctx_q[b_pchunk] == b_ctx && ct_chunk_q[b_pchunk] == b_e[SEQ_W-1:2] && b_slot == {b_pchunk, b_e[1:0]}))
  `LFA_PROVE(p_rob_release_settled,
             !b_step || b_state == SLOT_ARRIVED || b_state == SLOT_LOST || b_state == SLOT_RETURNED)
  `LFA_PROVE(p_rob_data_arrived,
             !(b_push && b_entry.op == OUT_DATA) || (b_step && b_state == SLOT_ARRIVED))

  // chunk ownership
  for (genvar p = 0; p < ROB_CHUNKS; p++) begin : g_chunk
    `LFA_PROVE(p_rob_table_owner, !ct_valid_q[p] || (owned_q[p] && ct_ctx_q[p] == owner_q[p]))
  end

  // The pairwise check grows with the square of the chunks, so the large build, where it would
  // be most of the simulation time, leaves it to the small build and the proofs
  if (ROB_CHUNKS <= 32) begin : g_unique
    for (genvar p = 0; p < ROB_CHUNKS; p++) begin : g_chunk
      for (genvar q = p + 1; q < ROB_CHUNKS; q++) begin : g_pair
        `LFA_PROVE(p_rob_table_unique,
                   !(ct_valid_q[p] && ct_valid_q[q] && ct_ctx_q[p] == ct_ctx_q[q]
                   && ct_chunk_q[p] == ct_chunk_q[q]))
      end
    end
  end
  `LFA_PROVE(p_rob_free_owned,
             !free_valid_o || (owned_q[free_o.pchunk] && owner_q[free_o.pchunk] == free_o.ctx))

  // every accepted cell is released or counted exactly once
  `LFA_PROVE(p_rob_accept_empty, !h_accept || !pending_q[h_slot])
  `LFA_PROVE(p_rob_settle_once, !(b_step && b_state == SLOT_ARRIVED) || pending_q[b_slot])
  `LFA_PROVE(
      p_rob_settle_counted,
      !(b_step && b_state == SLOT_ARRIVED) || (b_push && b_entry.op == OUT_DATA) || evt_d.orphan_drop)
  // A flush drops the last cell of a chunk in the cycle that frees it
  logic [SLOTS_PER_CHUNK-1:0] flush_dropping;

  assign flush_dropping = fl_drop_cell ? SLOTS_PER_CHUNK'(1) << fl_index : '0;

  `LFA_PROVE(p_rob_free_settled,
             !fr_valid || (pending_q[{fr_pchunk, 2'd0}+:SLOTS_PER_CHUNK] & ~flush_dropping) == '0)
  `LFA_PROVE(
      p_rob_drop_counted,
      !drop_prev_q || (evt_o.restart_drop || evt_o.epoch_drop || evt_o.out_of_window || evt_o.no_chunk || evt_o.late_drop || evt_o.duplicate))

  // filling slots and the loss sweep
  `LFA_PROVE(p_rob_lost_not_filling,
             !sw_mark || (state_q[sw_slot] != SLOT_FILLING && !(h_accept && h_slot == sw_slot)))
  `LFA_PROVE(
      p_rob_free_not_filling,
      !fr_valid || (state_q[{fr_pchunk, 2'd0}] != SLOT_FILLING && state_q[{fr_pchunk, 2'd1}] != SLOT_FILLING && state_q[{fr_pchunk, 2'd2}] != SLOT_FILLING && state_q[{fr_pchunk, 2'd3}] != SLOT_FILLING))
  `LFA_PROVE(p_rob_lost_below_grant, !sw_mark || seq_lt(sw_e, {grant_q[sw_ctx], 2'b00}))

  // events that the BMC depth must reach
  `LFA_REACH(c_rob_release_data, b_push && b_entry.op == OUT_DATA)
  `LFA_REACH(c_rob_release_lost, b_step && b_state == SLOT_LOST)
  `LFA_REACH(c_rob_free, free_valid_o)
  `LFA_REACH(c_rob_lost, sw_mark)
  `LFA_REACH(c_rob_drop, drop_prev_q)
  `LFA_REACH(c_rob_out_last, m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o)

  // egress handshake
  `LFA_PROVE(
      p_rob_egress_hold,
      !(out_valid_q && !out_ready_q) || (m_axis_tvalid_o && m_axis_tkeep_o == out_keep_q && m_axis_tlast_o == out_last_q && m_axis_tid_o == out_id_q && m_axis_tdest_o == out_dest_q && m_axis_tuser_o == out_user_q))
  `LFA_PROVE(p_rob_egress_data_hold, !(out_valid_q && !out_ready_q) || m_axis_tdata_o == out_data_q)

endmodule
