// Ingress credit and dequeue. We pick one VOQ a cycle for ibuf to dequeue and
// number each cell at the pick, against the grant edge. Per-VOQ counters and
// edges sit in register files, one owning stage each (enqueue, pick, grant,
// report), and the scheduler works from per-VOQ bitmaps that those stages keep
// exact. The restart exchange with each destination runs beside the data path.

`include "lfa_assert.svh"

module lfa_icred
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                         clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  cfg_t                         cfg_i,
    // ibuf
    input  logic       [    NUM_VOQ-1:0] nonempty_i,
    input  logic                         enq_valid_i,
    input  voq_t                         enq_voq_i,
    output logic                         deq_valid_o,
    output voq_t                         deq_voq_o,
    input  logic                         deq_valid_i,
    input  voq_t                         deq_voq_i,
    input  cell_desc_t                   deq_desc_i,
    output logic                         rel_valid_o,
    output islot_t                       rel_slot_o,
    output class_t                       rel_class_o,
    output logic                         flush_valid_o,
    output voq_t                         flush_voq_o,
    input  logic                         flush_ready_i,
    // ltx
    input  logic       [NUM_CLASSES-1:0] class_ok_i,
    output logic                         cell_valid_o,
    input  logic                         cell_ready_i,
    output tx_cell_t                     cell_o,
    output logic                         c3_valid_o,
    input  logic                         c3_ready_i,
    output tx_cell_t                     c3_o,
    output logic                         vs_valid_o,
    input  logic                         vs_ready_i,
    output vs_msg_t                      vs_o,
    // GRANT from lrx
    input  logic                         grant_valid_i,
    output logic                         grant_ready_o,
    input  grant_msg_t                   grant_i,
    output logic       [  NUM_NODES-1:0] peer_sync_o,
    output icred_evt_t                   evt_o
);

  // Cells picked and not yet numbered, per output queue
  localparam int unsigned OUT_DEPTH = 4;

  // Free-running time and static configuration
  now_t now_q;
  logic enable_q;
  logic withdraw;
  logic [NUM_CLASSES-1:0] class_ok_q;
  // Per-destination state
  logic [NUM_NODES-1:0] peer_en_q;
  logic holdoff_done_q;
  logic [NUM_NODES-1:0] sync_q;
  epoch_t [NUM_NODES-1:0] epoch_q;
  logic [NUM_NODES-1:0] c3_return_q;
  logic [NUM_NODES-1:0] guard_on_q;
  now_t [NUM_NODES-1:0] gstamp_q;
  logic [NUM_NODES-1:0] quiet;
  logic [NUM_NODES-1:0] drained;
  logic [NUM_NODES-1:0] rst_req;
  logic [NUM_NODES-1:0] report_ok;
  logic flush_hit;

  assign report_ok = sync_q & peer_en_q;

  // Drop mode per VOQ
  logic [NUM_VOQ-1:0] drop_q;

  // Enqueue and pick stages
  logic enq_we;
  voq_t enq_waddr;
  total_t enq_wdata;
  logic [NUM_VOQ-1:0] enq_zero;
  logic [1:0] enq_re;
  voq_t [1:0] enq_raddr;
  total_t [1:0] enq_rdata;

  lfa_icred_enq u_enq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enq_valid_i(enq_valid_i),
      .enq_voq_i  (enq_voq_i),
      .we_o       (enq_we),
      .waddr_o    (enq_waddr),
      .wdata_o    (enq_wdata),
      .zero_o     (enq_zero),
      .re_i       (enq_re),
      .raddr_i    (enq_raddr),
      .rdata_o    (enq_rdata)
  );

  logic pick_valid;
  voq_t pick_voq;
  logic ret_req;
  voq_t ret_voq;
  seq_t ret_seq;
  logic ret_load;
  logic p1_valid;
  pick_op_e p1_op;
  voq_t p1_voq;
  logic p2_valid;
  pick_op_e p2_op;
  voq_t p2_voq;
  logic edge_we;
  voq_t edge_waddr;
  chunk_no_t edge_wdata;
  logic [NUM_VOQ-1:0] edge_zero;
  logic edge_re;
  voq_t edge_raddr;
  chunk_no_t edge_rdata;
  logic g_cred_we;
  voq_t g_voq;
  sat_t g_cred;
  logic [1:0] word_re;
  voq_t [1:0] word_raddr;
  pick_word_t [1:0] word_rdata;
  logic word_we;
  logic dseq_moved;
  logic dseq_returned;
  voq_t word_waddr;
  pick_word_t word_wdata;
  logic [NUM_VOQ-1:0] dseq_zero;
  logic [NUM_VOQ-1:0] deq_zero;
  logic ap_valid;
  node_t ap_node;
  apply_e ap_kind;
  epoch_t g_epoch;
  chunk_no_t g_edge;
  sat_t [NUM_VOQ-1:0] avail;
  sat_t [NUM_VOQ-1:0] cred;
  logic num_valid;
  seq_t num_seq;
  logic num_used;
  logic num_chunk;
  logic cm_chunk;
  voq_t query_voq;
  logic query_hit;
  seq_t query_seq;
  logic p_report;
  voq_t p_report_voq;
  logic ret_push;
  vs_msg_t ret_msg;

  assign ret_load = ret_req && !flush_hit;

  lfa_icred_pick u_pick (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pick_valid_i    (pick_valid),
      .pick_voq_i      (pick_voq),
      .ret_load_i      (ret_load),
      .ret_voq_i       (ret_voq),
      .ret_seq_i       (ret_seq),
      .flush_load_i    (flush_hit),
      .flush_voq_i     (flush_voq_o),
      .p1_valid_o      (p1_valid),
      .p1_op_o         (p1_op),
      .p1_voq_o        (p1_voq),
      .p2_valid_o      (p2_valid),
      .p2_op_o         (p2_op),
      .p2_voq_o        (p2_voq),
      .enq_valid_i     (enq_valid_i),
      .enq_voq_i       (enq_voq_i),
      .enq_we_i        (enq_we),
      .enq_waddr_i     (enq_waddr),
      .enq_wdata_i     (enq_wdata),
      .enq_zero_i      (enq_zero),
      .enq_re_o        (enq_re[0]),
      .enq_raddr_o     (enq_raddr[0]),
      .enq_rdata_i     (enq_rdata[0]),
      .edge_we_i       (edge_we),
      .edge_waddr_i    (edge_waddr),
      .edge_wdata_i    (edge_wdata),
      .edge_zero_i     (edge_zero),
      .edge_re_o       (edge_re),
      .edge_raddr_o    (edge_raddr),
      .edge_rdata_i    (edge_rdata),
      .grant_cred_we_i (g_cred_we),
      .grant_cred_voq_i(g_voq),
      .grant_cred_i    (g_cred),
      .word_re_i       (word_re),
      .word_raddr_i    (word_raddr),
      .word_rdata_o    (word_rdata),
      .word_we_o       (word_we),
      .moved_o         (dseq_moved),
      .returned_o      (dseq_returned),
      .word_waddr_o    (word_waddr),
      .word_wdata_o    (word_wdata),
      .dseq_zero_o     (dseq_zero),
      .deq_zero_o      (deq_zero),
      .drop_i          (drop_q),
      .report_ok_i     (report_ok),
      .epoch_i         (epoch_q),
      .ap_valid_i      (ap_valid),
      .ap_node_i       (ap_node),
      .ap_kind_i       (ap_kind),
      .ap_edge_i       (g_edge),
      .avail_o         (avail),
      .cred_o          (cred),
      .num_valid_o     (num_valid),
      .num_seq_o       (num_seq),
      .num_used_o      (num_used),
      .num_chunk_o     (num_chunk),
      .report_o        (p_report),
      .report_voq_o    (p_report_voq),
      .ret_push_o      (ret_push),
      .ret_msg_o       (ret_msg)
  );

  // Eligibility and pick
  logic take_hi;
  logic take_lo;
  logic ret_flight;
  logic hold;
  logic hi_room;
  logic lo_room;

  // Credit return between R and the end of P2
  assign ret_flight = ret_req || (p1_valid && (p1_op == OP_RETURN)) ||
      (p2_valid && (p2_op == OP_RETURN));
  assign hold = flush_valid_o || ret_req;

  lfa_icred_arb u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_q),
      .hold_i      (hold),
      .peer_en_i   (peer_en_q),
      .sync_i      (sync_q),
      .quiet_i     (quiet),
      .nonempty_i  (nonempty_i),
      .drop_i      (drop_q),
      .avail_i     (avail),
      .cred_i      (cred),
      .p1_valid_i  (p1_valid),
      .p1_op_i     (p1_op),
      .p1_voq_i    (p1_voq),
      .p2_valid_i  (p2_valid),
      .p2_op_i     (p2_op),
      .p2_voq_i    (p2_voq),
      .class_ok_i  (class_ok_q),
      .hi_room_i   (hi_room),
      .lo_room_i   (lo_room),
      .quantum_i   (cfg_i.dwrr_quantum),
      .deq_valid_i (deq_valid_i),
      .deq_voq_i   (deq_voq_i),
      .deq_len_m1_i(deq_desc_i.len_m1),
      .take_hi_o   (take_hi),
      .take_lo_o   (take_lo),
      .pick_valid_o(pick_valid),
      .pick_voq_o  (pick_voq)
  );

  assign deq_valid_o = pick_valid;
  assign deq_voq_o   = pick_voq;

  // Commit
  logic cm_valid;
  logic cm_send;
  logic cm_drop;
  logic rel_pulled;
  voq_t cm_voq;
  logic cm_last;
  logic g_held;
  logic g_last_chunk;
  seq_t g_last_seq;

  lfa_icred_commit #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_q),
      .withdraw_i        (withdraw),
      .peer_mask_i       (cfg_i.peer_mask),
      .peer_en_i         (peer_en_q),
      .sync_i            (sync_q),
      .epoch_i           (epoch_q),
      .drop_i            (drop_q),
      .take_hi_i         (take_hi),
      .take_lo_i         (take_lo),
      .hi_room_o         (hi_room),
      .lo_room_o         (lo_room),
      .num_valid_i       (num_valid),
      .num_seq_i         (num_seq),
      .num_voq_i         (p2_voq),
      .num_used_i        (num_used),
      .num_chunk_i       (num_chunk),
      .deq_valid_i       (deq_valid_i),
      .deq_voq_i         (deq_voq_i),
      .deq_desc_i        (deq_desc_i),
      .cm_valid_o        (cm_valid),
      .cm_send_o         (cm_send),
      .cm_drop_o         (cm_drop),
      .cm_voq_o          (cm_voq),
      .cm_last_o         (cm_last),
      .cm_chunk_o        (cm_chunk),
      .query_voq_i       (query_voq),
      .query_hit_o       (query_hit),
      .query_seq_o       (query_seq),
      .grant_voq_i       (g_voq),
      .grant_last_chunk_i(g_last_chunk),
      .grant_last_seq_i  (g_last_seq),
      .ap_valid_i        (ap_valid),
      .ap_node_i         (ap_node),
      .held_o            (g_held),
      .cell_valid_o      (cell_valid_o),
      .cell_ready_i      (cell_ready_i),
      .cell_o            (cell_o),
      .c3_valid_o        (c3_valid_o),
      .c3_ready_i        (c3_ready_i),
      .c3_o              (c3_o),
      .rel_valid_o       (rel_valid_o),
      .rel_slot_o        (rel_slot_o),
      .rel_class_o       (rel_class_o),
      .rel_pulled_o      (rel_pulled)
  );

  // Grant stage
  logic  g_kill;
  logic  g_apply;
  logic  g_adopt;
  logic  g_adopt_return;
  logic  g_heard;
  logic  ret_repeat;
  node_t g_node;

  lfa_icred_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .guard_time_i  (cfg_i.guard_time),
      .now_i         (now_q),
      .enable_i      (enable_q),
      .holdoff_done_i(holdoff_done_q),
      .grant_valid_i (grant_valid_i),
      .grant_ready_o (grant_ready_o),
      .grant_i       (grant_i),
      .peer_en_i     (peer_en_q),
      .sync_i        (sync_q),
      .epoch_i       (epoch_q),
      .guard_on_i    (guard_on_q),
      .gstamp_i      (gstamp_q),
      .drained_i     (drained),
      .word_re_o     (word_re[0]),
      .word_raddr_o  (word_raddr[0]),
      .dseq_rdata_i  (word_rdata[0].dseq),
      .word_we_i     (word_we),
      .word_waddr_i  (word_waddr),
      .dseq_wdata_i  (word_wdata.dseq),
      .dseq_zero_i   (dseq_zero),
      .p2_valid_i    (p2_valid),
      .p2_voq_i      (p2_voq),
      .avail_i       (avail),
      .ap_valid_i    (ap_valid),
      .ap_node_i     (ap_node),
      .ap_kind_i     (ap_kind),
      .edge_we_o     (edge_we),
      .edge_waddr_o  (edge_waddr),
      .edge_wdata_o  (edge_wdata),
      .edge_zero_o   (edge_zero),
      .edge_re_i     (edge_re),
      .edge_raddr_i  (edge_raddr),
      .edge_rdata_o  (edge_rdata),
      .node_o        (g_node),
      .epoch_o       (g_epoch),
      .edge_o        (g_edge),
      .voq_o         (g_voq),
      .cred_we_o     (g_cred_we),
      .cred_o        (g_cred),
      .last_chunk_o  (g_last_chunk),
      .last_seq_o    (g_last_seq),
      .heard_o       (g_heard),
      .kill_o        (g_kill),
      .apply_o       (g_apply),
      .adopt_o       (g_adopt),
      .adopt_return_o(g_adopt_return)
  );

  // Report side
  logic  walk_restart;
  logic  walk_guard_end;
  node_t walk_dst;
  logic  take_node;
  voq_t  sel_voq;
  logic  restart_sent;
  logic  restart_again;
  node_t restart_node;

  lfa_icred_vs u_vs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_q),
      .withdraw_i        (withdraw),
      .peer_mask_i       (cfg_i.peer_mask),
      .holdoff_done_i    (holdoff_done_q),
      .resync_period_i   (cfg_i.resync_period),
      .guard_time_i      (cfg_i.guard_time),
      .idle_time_i       (cfg_i.idle_time),
      .now_i             (now_q),
      .report_ok_i       (report_ok),
      .peer_en_i         (peer_en_q),
      .sync_i            (sync_q),
      .epoch_i           (epoch_q),
      .c3_return_i       (c3_return_q),
      .gstamp_i          (gstamp_q),
      .rst_req_i         (rst_req),
      .avail_i           (avail),
      .ap_valid_i        (ap_valid),
      .ap_node_i         (ap_node),
      .ap_kind_i         (ap_kind),
      .walk_node_o       (walk_dst),
      .walk_restart_o    (walk_restart),
      .walk_guard_end_o  (walk_guard_end),
      .take_node_o       (take_node),
      .sel_voq_o         (sel_voq),
      .restart_sent_o    (restart_sent),
      .restart_again_o   (restart_again),
      .restart_node_o    (restart_node),
      .enq_valid_i       (enq_valid_i),
      .enq_voq_i         (enq_voq_i),
      .enq_we_i          (enq_we),
      .enq_waddr_i       (enq_waddr),
      .enq_wdata_i       (enq_wdata),
      .enq_zero_i        (enq_zero),
      .enq_re_o          (enq_re[1]),
      .enq_raddr_o       (enq_raddr[1]),
      .enq_rdata_i       (enq_rdata[1]),
      .word_we_i         (word_we),
      .word_waddr_i      (word_waddr),
      .word_wdata_i      (word_wdata),
      .dseq_zero_i       (dseq_zero),
      .deq_zero_i        (deq_zero),
      .dseq_moved_i      (dseq_moved),
      .dseq_returned_i   (dseq_returned),
      .word_re_o         (word_re[1]),
      .word_raddr_o      (word_raddr[1]),
      .word_rdata_i      (word_rdata[1]),
      .p1_valid_i        (p1_valid),
      .p1_voq_i          (p1_voq),
      .p1_return_i       (p1_op == OP_RETURN),
      .p2_valid_i        (p2_valid),
      .p2_voq_i          (p2_voq),
      .p2_return_i       (p2_op == OP_RETURN),
      .p2_num_i          (num_valid && num_used),
      .p2_seq_i          (num_seq),
      .pick_report_i     (p_report),
      .pick_report_voq_i (p_report_voq),
      .query_voq_o       (query_voq),
      .query_hit_i       (query_hit),
      .query_seq_i       (query_seq),
      .ret_req_o         (ret_req),
      .ret_voq_o         (ret_voq),
      .ret_seq_o         (ret_seq),
      .ret_accept_i      (ret_load),
      .ret_push_i        (ret_push),
      .ret_msg_i         (ret_msg),
      .cm_send_i         (cm_send),
      .cm_drop_i         (cm_drop),
      .cm_voq_i          (cm_voq),
      .cm_last_i         (cm_last),
      .cm_chunk_i        (cm_chunk),
      .grant_voq_i       (g_voq),
      .grant_last_chunk_i(g_last_chunk),
      .grant_held_i      (g_held),
      .grant_heard_i     (g_heard),
      .drop_o            (drop_q),
      .vs_valid_o        (vs_valid_o),
      .vs_ready_i        (vs_ready_i),
      .vs_o              (vs_o),
      .ret_repeat_o      (ret_repeat)
  );

  // Destinations
  lfa_icred_dest u_dest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable),
      .peer_mask_i     (cfg_i.peer_mask),
      .guard_time_i    (cfg_i.guard_time),
      .now_i           (now_q),
      .enq_valid_i     (enq_valid_i),
      .enq_voq_i       (enq_voq_i),
      .pick_valid_i    (pick_valid),
      .pick_voq_i      (pick_voq),
      .cm_valid_i      (cm_valid),
      .cm_voq_i        (cm_voq),
      .ret_flight_i    (ret_flight),
      .kill_i          (g_kill),
      .apply_i         (g_apply),
      .adopt_i         (g_adopt),
      .adopt_return_i  (g_adopt_return),
      .grant_node_i    (g_node),
      .grant_epoch_i   (g_epoch),
      .walk_restart_i  (walk_restart),
      .walk_guard_end_i(walk_guard_end),
      .walk_node_i     (walk_dst),
      .restart_taken_i (take_node),
      .taken_node_i    (voq_node(sel_voq)),
      .restart_again_i (restart_again),
      .restart_node_i  (restart_node),
      .peer_en_o       (peer_en_q),
      .holdoff_done_o  (holdoff_done_q),
      .sync_o          (sync_q),
      .epoch_o         (epoch_q),
      .c3_return_o     (c3_return_q),
      .guard_on_o      (guard_on_q),
      .gstamp_o        (gstamp_q),
      .quiet_o         (quiet),
      .drained_o       (drained),
      .rst_req_o       (rst_req),
      .ap_valid_o      (ap_valid),
      .ap_node_o       (ap_node),
      .ap_kind_o       (ap_kind),
      .flush_valid_o   (flush_valid_o),
      .flush_voq_o     (flush_voq_o),
      .flush_ready_i   (flush_ready_i),
      .flush_hit_o     (flush_hit)
  );

  `LFA_ASSERT(a_one_return_event, !(ret_push && ret_repeat), clk_i, rst_ni)

  // Time and configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= '0;
      enable_q   <= 1'b0;
      class_ok_q <= '0;
    end else begin
      now_q      <= now_q + now_t'(1);
      enable_q   <= cfg_i.enable;
      class_ok_q <= class_ok_i;
    end
  end

  // Offers to ltx are withdrawn only while both our registered enable and the
  // live one are clear. ltx reads the live enable, so it cannot take an offer in
  // the cycle in which it is withdrawn. An offer to a disabled peer is withdrawn
  // the same way, on peer_en_q and the live PEER_MASK bit.
  assign withdraw = !enable_q && !cfg_i.enable;
  assign peer_sync_o = sync_q;

  // Fields of cfg_t used by other units
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.node_id, cfg_i.reserve, cfg_i.class_shift, cfg_i.voq_shift, cfg_i.egress_weight,
      cfg_i.loss_timeout, cfg_i.drain_time, cfg_i.owner_idle_timeout, cfg_i.pacer_rate,
      cfg_i.source_cap, cfg_i.standing_credit, cfg_i.owner_reserve, cfg_i.class_pool,
      cfg_i.link_alloc, cfg_i.link_sync_period, cfg_i.link_init_timeout};

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o.restart_drop  <= cm_drop || rel_pulled;
      evt_o.credit_return <= ret_push || ret_repeat;
      evt_o.restart_sent  <= restart_sent;
    end
  end

  // Assertions
  `LFA_ASSERT_KNOWN(a_deq_known, deq_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_vs_known, vs_valid_o, clk_i, rst_ni)

  `LFA_ASSERT(a_flush_not_deq, (flush_valid_o && deq_valid_o) |-> (flush_voq_o != deq_voq_o),
              clk_i, rst_ni)
  `LFA_ASSERT(a_flush_no_enq, (flush_hit && enq_valid_i) |-> (flush_voq_o != enq_voq_i), clk_i,
              rst_ni)
  for (genvar v = 0; v < NUM_VOQ; v++) begin : g_voq_checks
    `LFA_ASSERT(a_cred_zero_edge, edge_zero[v] |-> (cred[v] == '0), clk_i, rst_ni)
  end
  `LFA_ASSERT_NEXT(a_no_deq_when_off, !enable_q, !deq_valid_o, clk_i, rst_ni)

  `LFA_COVER(c_credit_return, ret_push, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Offers to a peer whose bit has been clear for three cycles are gone. A class 3
  // pull can wait a cycle behind the lower slot's release, so it gets four.
  logic [2:0][NUM_NODES-1:0] mask_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_hist_q <= '1;
    end else begin
      mask_hist_q <= {mask_hist_q[1:0], cfg_i.peer_mask};
    end
  end

  function automatic logic peer_seen(node_t node, logic [NUM_NODES-1:0] mask,
                                     logic [2:0][NUM_NODES-1:0] hist, int unsigned cycles);
    logic seen;
    seen = mask[node];
    for (int k = 0; k < 3; k++) begin
      if (k < int'(cycles) - 1) begin
        seen |= hist[k][node];
      end
    end
    return seen;
  endfunction

  `LFA_ASSERT(a_cell_peer_gone, cell_valid_o |-> peer_seen(cell_o.dst, cfg_i.peer_mask,
                                                           mask_hist_q, 3), clk_i, rst_ni)
  `LFA_ASSERT(a_c3_peer_gone, c3_valid_o |-> peer_seen(c3_o.dst, cfg_i.peer_mask, mask_hist_q, 4),
              clk_i, rst_ni)
  `LFA_ASSERT(a_vs_peer_gone, vs_valid_o |-> peer_seen(vs_o.peer, cfg_i.peer_mask, mask_hist_q, 3),
              clk_i, rst_ni)
`endif

endmodule
