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
  logic [NUM_CLASSES-1:0] class_ok_q;
  // Per-destination state
  logic [NUM_NODES-1:0] peer_en_q;
  logic holdoff_done_q;
  logic [NUM_NODES-1:0] sync_q;
  epoch_t [NUM_NODES-1:0] epoch_q;
  logic [NUM_NODES-1:0] guard_on_q;
  now_t [NUM_NODES-1:0] gstamp_q;
  logic [NUM_NODES-1:0] quiet;
  logic [NUM_NODES-1:0] drained;
  logic [NUM_NODES-1:0] rst_req;
  logic [NUM_NODES-1:0] report_ok;
  logic flush_hit;

  assign report_ok = sync_q & peer_en_q;

  // Per-VOQ flags
  logic [NUM_VOQ-1:0] open_q;
  logic [NUM_VOQ-1:0] drop_q;
  logic [NUM_VOQ-1:0] vs_pend_q;
  logic [NUM_VOQ-1:0] chk_q;

  // ---------------------------------------------------------------------------
  // Enqueue and pick stages
  // ---------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------
  // Eligibility and pick
  // ---------------------------------------------------------------------------

  logic [NUM_CLASSES-1:0][NUM_NODES-1:0] elig;
  logic hi_room;
  logic lo_room;
  logic ret_flight;
  logic hold;

  // Picks still in P1 or P2 are not in the bitmaps yet; a return or flush there
  // is about to rewrite them, so its VOQ waits.
  assign ret_flight = ret_req || (p1_valid && (p1_op == OP_RETURN)) ||
      (p2_valid && (p2_op == OP_RETURN));
  assign hold = flush_valid_o || ret_req;

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      node_t node;
      logic  base;
      logic  in_p1;
      logic  in_p2;
      logic  busy;
      sat_t  ahead;
      node = voq_node(voq_t'(v));
      base = enable_q && !hold && peer_en_q[node] && sync_q[node] && nonempty_i[v];
      in_p1 = p1_valid && (p1_voq == voq_t'(v));
      in_p2 = p2_valid && (p2_voq == voq_t'(v));
      busy = (in_p1 && (p1_op != OP_PICK)) || (in_p2 && (p2_op != OP_PICK));
      ahead = sat_t'(in_p1) + sat_t'(in_p2);
      elig[voq_class(voq_t'(v))][node] = base && !busy &&
          (drop_q[v] ? quiet[node] && !(pick_valid && (voq_node(pick_voq) == node)) &&
           (avail[v] != '0) : (avail[v] > ahead) && (cred[v] > ahead));
    end
  end

  logic charge_valid;
  logic [LEN_W:0] charge_bytes;
  logic take_hi;
  logic take_lo;

  assign charge_valid = deq_valid_i;
  assign charge_bytes = {1'b0, deq_desc_i.len_m1} + (LEN_W + 1)'(1);

  lfa_icred_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .elig_i        (elig),
      .class_ok_i    (class_ok_q),
      .hi_room_i     (hi_room),
      .lo_room_i     (lo_room),
      .quantum_i     (cfg_i.dwrr_quantum),
      .charge_valid_i(charge_valid),
      .charge_class_i(voq_class(deq_voq_i)),
      .charge_bytes_i(charge_bytes),
      .take_hi_o     (take_hi),
      .take_lo_o     (take_lo),
      .pick_valid_o  (pick_valid),
      .pick_voq_o    (pick_voq)
  );

  assign deq_valid_o = pick_valid;
  assign deq_voq_o   = pick_voq;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  logic  cm_valid;
  logic  cm_send;
  logic  cm_drop;
  voq_t  cm_voq;
  node_t cm_node;
  logic  cm_last;
  seq_t  cm_seq;
  logic  g_inside;

  lfa_icred_commit #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_commit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .peer_en_i    (peer_en_q),
      .sync_i       (sync_q),
      .epoch_i      (epoch_q),
      .drop_i       (drop_q),
      .take_hi_i    (take_hi),
      .take_lo_i    (take_lo),
      .hi_room_o    (hi_room),
      .lo_room_o    (lo_room),
      .num_valid_i  (num_valid),
      .num_seq_i    (num_seq),
      .num_voq_i    (p2_voq),
      .num_used_i   (num_used),
      .num_chunk_i  (num_chunk),
      .deq_valid_i  (deq_valid_i),
      .deq_voq_i    (deq_voq_i),
      .deq_desc_i   (deq_desc_i),
      .cm_valid_o   (cm_valid),
      .cm_send_o    (cm_send),
      .cm_drop_o    (cm_drop),
      .cm_voq_o     (cm_voq),
      .cm_last_o    (cm_last),
      .cm_chunk_o   (cm_chunk),
      .cm_seq_o     (cm_seq),
      .query_voq_i  (query_voq),
      .query_hit_o  (query_hit),
      .query_seq_o  (query_seq),
      .g_query_voq_i(g_voq),
      .g_query_hit_o(g_inside),
      .cell_valid_o (cell_valid_o),
      .cell_ready_i (cell_ready_i),
      .cell_o       (cell_o),
      .c3_valid_o   (c3_valid_o),
      .c3_ready_i   (c3_ready_i),
      .c3_o         (c3_o),
      .rel_valid_o  (rel_valid_o),
      .rel_slot_o   (rel_slot_o),
      .rel_class_o  (rel_class_o)
  );

  assign cm_node = voq_node(cm_voq);

  // ---------------------------------------------------------------------------
  // Grant stage
  // ---------------------------------------------------------------------------
  logic g_kill;
  logic g_apply;
  logic g_adopt;
  logic g_last_chunk;
  seq_t g_last_seq;
  logic g_heard;
  logic ret_repeat;
  logic [NUM_VOQ-1:0] heard_q;
  logic [NUM_VOQ-1:0] ret_open_q;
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
      .adopt_o       (g_adopt)
  );

  // ---------------------------------------------------------------------------
  // Walker and report stage
  // ---------------------------------------------------------------------------

  voq_t  walk_voq;
  node_t walk_dst;
  voq_t  sweep_voq;
  logic  sweep_lap;
  logic  walk_step;
  logic  walk_restart;
  logic  walk_guard_end;
  logic  take_voq;
  logic  take_node;
  voq_t  sel_voq;
  logic  repend;
  voq_t  repend_voq;
  logic  restart_sent;
  logic  restart_again;
  node_t restart_node;

  lfa_icred_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .resync_period_i(cfg_i.resync_period),
      .guard_time_i   (cfg_i.guard_time),
      .now_i          (now_q),
      .walk_voq_o     (walk_voq),
      .sync_i         (sync_q[walk_dst]),
      .peer_en_i      (peer_en_q[walk_dst]),
      .gstamp_i       (gstamp_q[walk_dst]),
      .restart_o      (walk_restart),
      .guard_end_o    (walk_guard_end),
      .step_i         (walk_step),
      .sweep_voq_o    (sweep_voq),
      .sweep_lap_o    (sweep_lap)
  );

  assign walk_dst = voq_node(walk_voq);

  lfa_icred_report u_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_q),
      .holdoff_done_i (holdoff_done_q),
      .idle_time_i    (cfg_i.idle_time),
      .now_coarse_i   (now_q[NOW_W-1:VOQ_W]),
      .vs_pend_i      (vs_pend_q),
      .chk_i          (chk_q),
      .rst_req_i      (rst_req),
      .take_voq_o     (take_voq),
      .take_node_o    (take_node),
      .sel_voq_o      (sel_voq),
      .repend_o       (repend),
      .repend_voq_o   (repend_voq),
      .restart_sent_o (restart_sent),
      .restart_again_o(restart_again),
      .restart_node_o (restart_node),
      .walk_voq_i     (sweep_voq),
      .walk_lap_i     (sweep_lap),
      .walk_step_o    (walk_step),
      .report_ok_i    (report_ok),
      .heard_i        (heard_q),
      .ret_open_i     (ret_open_q),
      .peer_en_i      (peer_en_q),
      .sync_i         (sync_q),
      .epoch_i        (epoch_q),
      .ap_valid_i     (ap_valid),
      .ap_node_i      (ap_node),
      .enq_we_i       (enq_we),
      .enq_waddr_i    (enq_waddr),
      .enq_wdata_i    (enq_wdata),
      .enq_zero_i     (enq_zero),
      .enq_re_o       (enq_re[1]),
      .enq_raddr_o    (enq_raddr[1]),
      .enq_rdata_i    (enq_rdata[1]),
      .word_we_i      (word_we),
      .word_waddr_i   (word_waddr),
      .word_wdata_i   (word_wdata),
      .dseq_zero_i    (dseq_zero),
      .deq_zero_i     (deq_zero),
      .word_re_o      (word_re[1]),
      .word_raddr_o   (word_raddr[1]),
      .word_rdata_i   (word_rdata[1]),
      .p1_valid_i     (p1_valid),
      .p1_voq_i       (p1_voq),
      .p1_return_i    (p1_op == OP_RETURN),
      .p2_valid_i     (p2_valid),
      .p2_voq_i       (p2_voq),
      .p2_return_i    (p2_op == OP_RETURN),
      .p2_num_i       (num_valid && num_used),
      .p2_seq_i       (num_seq),
      .query_voq_o    (query_voq),
      .query_hit_i    (query_hit),
      .query_seq_i    (query_seq),
      .ret_req_o      (ret_req),
      .ret_voq_o      (ret_voq),
      .ret_seq_o      (ret_seq),
      .ret_accept_i   (ret_load),
      .ret_push_i     (ret_push),
      .ret_msg_i      (ret_msg),
      .vs_valid_o     (vs_valid_o),
      .vs_ready_i     (vs_ready_i),
      .vs_o           (vs_o),
      .ret_repeat_o   (ret_repeat)
  );

  // ---------------------------------------------------------------------------
  // Destinations
  // ---------------------------------------------------------------------------

  lfa_icred_dest u_dest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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

  // ---------------------------------------------------------------------------
  // Per-VOQ flags
  // ---------------------------------------------------------------------------

  // Last-chunk report held for the cell that crossed
  // When a GRANT makes the chunk at dseq the last granted one while the cell that
  // brought dseq there is still inside icred, a report now would show the sent edge
  // short of that chunk. We hold the report until the commit hands that cell to ltx.
  // One such wait at a time, and a second one is reported at once as before.
  logic late_valid_q;
  voq_t late_voq_q;
  seq_t late_seq_q;
  logic late_fire;
  logic late_end;
  logic late_node_reset;
  logic g_node_reset;
  logic g_cell_now;
  logic g_defer;

  assign late_node_reset = ap_valid && (voq_node(late_voq_q) == ap_node);
  assign g_node_reset = ap_valid && (voq_node(g_voq) == ap_node);
  assign g_cell_now = cm_send && (cm_voq == g_voq) && (cm_seq == g_last_seq);
  assign late_fire = late_valid_q && cm_send && (cm_voq == late_voq_q) && (cm_seq == late_seq_q);
  assign late_end = late_valid_q &&
      (late_fire || (cm_drop && (cm_voq == late_voq_q)) || late_node_reset);
  assign g_defer = g_last_chunk && g_inside && !g_cell_now && !g_node_reset &&
      (!late_valid_q || late_end || (late_voq_q == g_voq));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
      late_voq_q   <= '0;
      late_seq_q   <= '0;
    end else begin
      if (g_defer) begin
        late_valid_q <= 1'b1;
        late_voq_q   <= g_voq;
        late_seq_q   <= g_last_seq;
      end else if (late_end) begin
        late_valid_q <= 1'b0;
      end
    end
  end

  logic [NUM_VOQ-1:0] open_d;
  logic [NUM_VOQ-1:0] drop_d;
  logic [NUM_VOQ-1:0] vs_pend_d;
  logic [NUM_VOQ-1:0] chk_d;
  logic flag_en;
  logic flag_clk;

  always_comb begin
    voq_t v;
    v         = '0;
    open_d    = open_q;
    drop_d    = drop_q;
    vs_pend_d = vs_pend_q;
    chk_d     = chk_q;

    // Commit
    if (cm_send) begin
      open_d[cm_voq] = !cm_last;
    end
    if (cm_drop && peer_en_q[cm_node]) begin
      drop_d[cm_voq] = !cm_last;
      open_d[cm_voq] = 1'b0;
    end

    // Report requests: taken by the report stage, set again by any new trigger
    if (take_voq) begin
      vs_pend_d[sel_voq] = 1'b0;
      chk_d[sel_voq] = 1'b0;
    end
    if (enq_valid_i) begin
      chk_d[enq_voq_i] = 1'b1;
    end
    if (p_report) begin
      vs_pend_d[p_report_voq] = 1'b1;
    end
    if (cm_chunk && peer_en_q[cm_node] && sync_q[cm_node]) begin
      vs_pend_d[cm_voq] = 1'b1;
    end
    if (g_last_chunk && !g_defer) begin
      vs_pend_d[g_voq] = 1'b1;
    end
    if (late_fire && peer_en_q[cm_node] && sync_q[cm_node]) begin
      vs_pend_d[cm_voq] = 1'b1;
    end
    if (repend) begin
      vs_pend_d[repend_voq] = 1'b1;
    end

    // Destination-wide change, last so that it wins
    if (ap_valid) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        v = voq_of(ap_node, class_t'(cls));
        open_d[v] = 1'b0;
        drop_d[v] = (ap_kind != APPLY_DISABLE) && (drop_q[v] || open_q[v]);
        vs_pend_d[v] = (ap_kind == APPLY_ADOPT) && (avail[v] != '0);
      end
    end
  end

  assign flag_en = cm_send || cm_drop || take_voq || enq_valid_i || p_report || cm_chunk || late_fire ||
      g_last_chunk || repend || ap_valid || !rst_ni;

  lfa_clk_gate u_flag_gate (
      .clk_i    (clk_i),
      .en_i     (flag_en),
      .test_en_i(1'b0),
      .gclk_o   (flag_clk)
  );

  always_ff @(posedge flag_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      drop_q    <= '0;
      vs_pend_q <= '0;
      chk_q     <= '0;
    end else begin
      open_q    <= open_d;
      drop_q    <= drop_d;
      vs_pend_q <= vs_pend_d;
      chk_q     <= chk_d;
    end
  end

  // Sent edge confirmed by a GRANT, cleared whenever P2 moves dseq. A restart,
  // adopt or disable leaves dseq at 0, which needs no report. ret_open marks a
  // dseq last moved by a credit return, whose repeats carry the returned range.
  logic [NUM_VOQ-1:0] heard_d;
  logic [NUM_VOQ-1:0] ret_open_d;
  logic heard_en;
  logic heard_clk;

  always_comb begin
    heard_d = heard_q;
    ret_open_d = ret_open_q;
    if (g_heard) begin
      heard_d[g_voq] = 1'b1;
    end
    if (dseq_moved) begin
      heard_d[word_waddr] = 1'b0;
      ret_open_d[word_waddr] = dseq_returned;
    end
    if (ap_valid) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        heard_d[voq_of(ap_node, class_t'(cls))] = 1'b1;
        ret_open_d[voq_of(ap_node, class_t'(cls))] = 1'b0;
      end
    end
  end

  assign heard_en = g_heard || dseq_moved || ap_valid || !rst_ni;

  lfa_clk_gate u_heard_gate (
      .clk_i    (clk_i),
      .en_i     (heard_en),
      .test_en_i(1'b0),
      .gclk_o   (heard_clk)
  );

  always_ff @(posedge heard_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      heard_q    <= '1;
      ret_open_q <= '0;
    end else begin
      heard_q    <= heard_d;
      ret_open_q <= ret_open_d;
    end
  end

  `LFA_ASSERT(a_heard_gate, !heard_en |-> (heard_d == heard_q) && (ret_open_d == ret_open_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_return_moves, dseq_returned |-> dseq_moved, clk_i, rst_ni)
  `LFA_ASSERT(a_one_return_event, !(ret_push && ret_repeat), clk_i, rst_ni)
  `LFA_ASSERT(a_move_unconfirms, dseq_moved && !ap_valid |=> !heard_q[$past(word_waddr)], clk_i,
              rst_ni)

  // ---------------------------------------------------------------------------
  // Time and configuration
  // ---------------------------------------------------------------------------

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

  assign peer_sync_o = sync_q;

  // Fields of cfg_t used by other units
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.node_id, cfg_i.reserve, cfg_i.class_shift, cfg_i.voq_shift, cfg_i.egress_weight,
      cfg_i.loss_timeout, cfg_i.drain_time, cfg_i.owner_idle_timeout, cfg_i.pacer_rate,
      cfg_i.source_cap, cfg_i.standing_credit, cfg_i.owner_reserve, cfg_i.class_pool,
      cfg_i.link_alloc, cfg_i.link_sync_period, cfg_i.link_init_timeout};

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES - 1; cls++) begin
        evt_o.cell_out[cls] <= cell_valid_o && cell_ready_i && (cell_o.cls == class_t'(cls));
        evt_o.pkt_out[cls]  <= cell_valid_o && cell_ready_i && (cell_o.cls == class_t'(cls)) &&
            cell_o.last;
      end
      evt_o.cell_out[NUM_CLASSES-1] <= c3_valid_o && c3_ready_i;
      evt_o.pkt_out[NUM_CLASSES-1] <= c3_valid_o && c3_ready_i && c3_o.last;
      evt_o.restart_drop <= cm_drop;
      evt_o.credit_return <= ret_push || ret_repeat;
      evt_o.restart_sent <= restart_sent;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `LFA_ASSERT(
      a_flag_gate,
      !flag_en |-> (open_d == open_q) && (drop_d == drop_q) && (vs_pend_d == vs_pend_q) && (chk_d == chk_q),
      clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_deq_known, deq_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_vs_known, vs_valid_o, clk_i, rst_ni)

  // The avail bitmap agrees with ibuf once the pick in P2 is counted; a flush in
  // P1 or P2 has emptied the list in ibuf already
  for (genvar v = 0; v < NUM_VOQ; v++) begin : g_voq_checks
    logic in_p2;
    logic flushing;
    assign in_p2 = p2_valid && (p2_op == OP_PICK) && (p2_voq == voq_t'(v));
    assign flushing = (p1_valid && (p1_op == OP_FLUSH) && (p1_voq == voq_t'(v))) ||
        (p2_valid && (p2_op == OP_FLUSH) && (p2_voq == voq_t'(v)));
    `LFA_ASSERT(a_avail_exact, !flushing |-> (nonempty_i[v] == (avail[v] > sat_t'(in_p2))), clk_i,
                rst_ni)
    `LFA_ASSERT(a_cred_zero_edge, edge_zero[v] |-> (cred[v] == '0), clk_i, rst_ni)
  end
  `LFA_ASSERT(a_flush_not_deq, (flush_valid_o && deq_valid_o) |-> (flush_voq_o != deq_voq_o),
              clk_i, rst_ni)
  `LFA_ASSERT(a_flush_no_enq, (flush_hit && enq_valid_i) |-> (flush_voq_o != enq_voq_i), clk_i,
              rst_ni)
  `LFA_ASSERT_NEXT(a_no_deq_when_off, !enable_q, !deq_valid_o, clk_i, rst_ni)

  `LFA_COVER(c_credit_return, ret_push, clk_i, rst_ni)
  `LFA_COVER(c_drop_rest, cm_drop && drop_q[cm_voq], clk_i, rst_ni)
  `LFA_COVER(c_last_chunk_held, late_fire, clk_i, rst_ni)
  `LFA_COVER(c_last_chunk_held_busy, g_last_chunk && g_inside && !g_defer && late_valid_q, clk_i,
             rst_ni)
  `LFA_COVER(c_back_to_back, pick_valid && $past(pick_valid) && (pick_voq == $past(pick_voq)),
             clk_i, rst_ni)

endmodule
