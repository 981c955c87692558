// Report side of icred. The walker, the report stage and the per-VOQ flags
// decide which VOQ_STATE goes out and when, and which idle VOQ gives its credit
// back. The flags collect report requests from the pick, grant and commit
// stages, and the report stage takes one VOQ a cycle from them or the sweep.

`include "lfa_assert.svh"

module lfa_icred_vs
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       enable_i,
    input  logic                       withdraw_i,
    input  logic       [NUM_NODES-1:0] peer_mask_i,
    input  logic                       holdoff_done_i,
    input  timer_t                     resync_period_i,
    input  timer_t                     guard_time_i,
    input  timer_t                     idle_time_i,
    input  now_t                       now_i,
    // destinations
    input  logic       [NUM_NODES-1:0] report_ok_i,
    input  logic       [NUM_NODES-1:0] peer_en_i,
    input  logic       [NUM_NODES-1:0] sync_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    input  logic       [NUM_NODES-1:0] c3_return_i,
    input  now_t       [NUM_NODES-1:0] gstamp_i,
    input  logic       [NUM_NODES-1:0] rst_req_i,
    input  sat_t       [  NUM_VOQ-1:0] avail_i,
    input  logic                       ap_valid_i,
    input  node_t                      ap_node_i,
    input  apply_e                     ap_kind_i,
    output node_t                      walk_node_o,
    output logic                       walk_restart_o,
    output logic                       walk_guard_end_o,
    output logic                       take_node_o,
    output voq_t                       sel_voq_o,
    output logic                       restart_sent_o,
    output logic                       restart_again_o,
    output node_t                      restart_node_o,
    // enqueue total copy
    input  logic                       enq_valid_i,
    input  voq_t                       enq_voq_i,
    input  logic                       enq_we_i,
    input  voq_t                       enq_waddr_i,
    input  total_t                     enq_wdata_i,
    input  logic       [  NUM_VOQ-1:0] enq_zero_i,
    output logic                       enq_re_o,
    output voq_t                       enq_raddr_o,
    input  total_t                     enq_rdata_i,
    // pick word copy
    input  logic                       word_we_i,
    input  voq_t                       word_waddr_i,
    input  pick_word_t                 word_wdata_i,
    input  logic       [  NUM_VOQ-1:0] dseq_zero_i,
    input  logic       [  NUM_VOQ-1:0] deq_zero_i,
    input  logic                       dseq_moved_i,
    input  logic                       dseq_returned_i,
    output logic                       word_re_o,
    output voq_t                       word_raddr_o,
    input  pick_word_t                 word_rdata_i,
    // pick stage
    input  logic                       p1_valid_i,
    input  voq_t                       p1_voq_i,
    input  logic                       p1_return_i,
    input  logic                       p2_valid_i,
    input  voq_t                       p2_voq_i,
    input  logic                       p2_return_i,
    input  logic                       p2_num_i,
    input  seq_t                       p2_seq_i,
    input  logic                       pick_report_i,
    input  voq_t                       pick_report_voq_i,
    output voq_t                       query_voq_o,
    input  logic                       query_hit_i,
    input  seq_t                       query_seq_i,
    output logic                       ret_req_o,
    output voq_t                       ret_voq_o,
    output seq_t                       ret_seq_o,
    input  logic                       ret_accept_i,
    input  logic                       ret_push_i,
    input  vs_msg_t                    ret_msg_i,
    // commit
    input  logic                       cm_send_i,
    input  logic                       cm_drop_i,
    input  voq_t                       cm_voq_i,
    input  logic                       cm_last_i,
    input  logic                       cm_chunk_i,
    // grant stage
    input  voq_t                       grant_voq_i,
    input  logic                       grant_last_chunk_i,
    input  logic                       grant_held_i,
    input  logic                       grant_heard_i,
    output logic       [  NUM_VOQ-1:0] drop_o,
    // ltx
    output logic                       vs_valid_o,
    input  logic                       vs_ready_i,
    output vs_msg_t                    vs_o,
    output logic                       ret_repeat_o
);

  voq_t walk_voq;
  voq_t sweep_voq;
  logic sweep_lap;
  logic walk_step;
  logic take_voq;
  logic repend;
  voq_t repend_voq;
  logic [NUM_VOQ-1:0] vs_pend_q;
  logic [NUM_VOQ-1:0] chk_q;
  logic [NUM_VOQ-1:0] heard_q;
  logic [NUM_VOQ-1:0] ret_open_q;

  lfa_icred_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .resync_period_i(resync_period_i),
      .guard_time_i   (guard_time_i),
      .now_i          (now_i),
      .walk_voq_o     (walk_voq),
      .sync_i         (sync_i[walk_node_o]),
      .peer_en_i      (peer_en_i[walk_node_o]),
      .gstamp_i       (gstamp_i[walk_node_o]),
      .restart_o      (walk_restart_o),
      .guard_end_o    (walk_guard_end_o),
      .step_i         (walk_step),
      .sweep_voq_o    (sweep_voq),
      .sweep_lap_o    (sweep_lap)
  );

  assign walk_node_o = voq_node(walk_voq);

  lfa_icred_report u_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .withdraw_i     (withdraw_i),
      .peer_mask_i    (peer_mask_i),
      .holdoff_done_i (holdoff_done_i),
      .idle_time_i    (idle_time_i),
      .guard_time_i   (guard_time_i),
      .now_coarse_i   (now_i[NOW_W-1:VOQ_W]),
      .vs_pend_i      (vs_pend_q),
      .chk_i          (chk_q),
      .rst_req_i      (rst_req_i),
      .take_voq_o     (take_voq),
      .take_node_o    (take_node_o),
      .sel_voq_o      (sel_voq_o),
      .repend_o       (repend),
      .repend_voq_o   (repend_voq),
      .restart_sent_o (restart_sent_o),
      .restart_again_o(restart_again_o),
      .restart_node_o (restart_node_o),
      .walk_voq_i     (sweep_voq),
      .walk_lap_i     (sweep_lap),
      .walk_step_o    (walk_step),
      .report_ok_i    (report_ok_i),
      .heard_i        (heard_q),
      .ret_open_i     (ret_open_q),
      .peer_en_i      (peer_en_i),
      .sync_i         (sync_i),
      .epoch_i        (epoch_i),
      .c3_return_i    (c3_return_i),
      .ap_valid_i     (ap_valid_i),
      .ap_node_i      (ap_node_i),
      .enq_we_i       (enq_we_i),
      .enq_waddr_i    (enq_waddr_i),
      .enq_wdata_i    (enq_wdata_i),
      .enq_zero_i     (enq_zero_i),
      .enq_re_o       (enq_re_o),
      .enq_raddr_o    (enq_raddr_o),
      .enq_rdata_i    (enq_rdata_i),
      .word_we_i      (word_we_i),
      .word_waddr_i   (word_waddr_i),
      .word_wdata_i   (word_wdata_i),
      .dseq_zero_i    (dseq_zero_i),
      .deq_zero_i     (deq_zero_i),
      .word_re_o      (word_re_o),
      .word_raddr_o   (word_raddr_o),
      .word_rdata_i   (word_rdata_i),
      .p1_valid_i     (p1_valid_i),
      .p1_voq_i       (p1_voq_i),
      .p1_return_i    (p1_return_i),
      .p2_valid_i     (p2_valid_i),
      .p2_voq_i       (p2_voq_i),
      .p2_return_i    (p2_return_i),
      .p2_num_i       (p2_num_i),
      .p2_seq_i       (p2_seq_i),
      .query_voq_o    (query_voq_o),
      .query_hit_i    (query_hit_i),
      .query_seq_i    (query_seq_i),
      .ret_req_o      (ret_req_o),
      .ret_voq_o      (ret_voq_o),
      .ret_seq_o      (ret_seq_o),
      .ret_accept_i   (ret_accept_i),
      .ret_push_i     (ret_push_i),
      .ret_msg_i      (ret_msg_i),
      .vs_valid_o     (vs_valid_o),
      .vs_ready_i     (vs_ready_i),
      .vs_o           (vs_o),
      .ret_repeat_o   (ret_repeat_o)
  );

  lfa_icred_flags u_flags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .peer_en_i         (peer_en_i),
      .sync_i            (sync_i),
      .avail_i           (avail_i),
      .ap_valid_i        (ap_valid_i),
      .ap_node_i         (ap_node_i),
      .ap_kind_i         (ap_kind_i),
      .cm_send_i         (cm_send_i),
      .cm_drop_i         (cm_drop_i),
      .cm_voq_i          (cm_voq_i),
      .cm_last_i         (cm_last_i),
      .cm_chunk_i        (cm_chunk_i),
      .grant_voq_i       (grant_voq_i),
      .grant_last_chunk_i(grant_last_chunk_i),
      .grant_held_i      (grant_held_i),
      .grant_heard_i     (grant_heard_i),
      .take_i            (take_voq),
      .take_voq_i        (sel_voq_o),
      .enq_valid_i       (enq_valid_i),
      .enq_voq_i         (enq_voq_i),
      .pick_report_i     (pick_report_i),
      .pick_report_voq_i (pick_report_voq_i),
      .repend_i          (repend),
      .repend_voq_i      (repend_voq),
      .dseq_moved_i      (dseq_moved_i),
      .dseq_returned_i   (dseq_returned_i),
      .dseq_voq_i        (word_waddr_i),
      .drop_o            (drop_o),
      .vs_pend_o         (vs_pend_q),
      .chk_o             (chk_q),
      .heard_o           (heard_q),
      .ret_open_o        (ret_open_q)
  );

  `LFA_ASSERT_KNOWN(a_take_known, take_voq, clk_i, rst_ni)

endmodule
