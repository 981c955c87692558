// Reorder and reassembly at egress. Arriving cells are matched to their chunk
// through the chunk table, checked against the context's window and slot state,
// and written into the egress cell memory; the egress side releases each
// context's cells in sequence order, cut-through per packet, while a background
// sweep turns a cell that is missing on evidence into a loss. Per-context and
// per-chunk tables live in register files inside the submodules that write them.

`include "lfa_assert.svh"

module lfa_rob
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                                          clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    // rob reads only the egress weights, the two timeouts and node_id
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                          cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // data cells from lrx
    input  logic         [    WR_STREAMS-1:0]             rxs_valid_i,
    output logic         [    WR_STREAMS-1:0]             rxs_ready_o,
    input  logic         [    WR_STREAMS-1:0]             rxs_sop_i,
    input  logic         [    WR_STREAMS-1:0]             rxs_eop_i,
    input  rx_cell_t     [    WR_STREAMS-1:0]             rxs_hdr_i,
    input  logic         [    WR_STREAMS-1:0][HOST_W-1:0] rxs_data_i,
    // egrant
    input  logic                                          alloc_valid_i,
    input  chunk_alloc_t                                  alloc_i,
    output logic                                          pass_valid_o,
    output ctx_t                                          pass_ctx_o,
    output logic                                          free_valid_o,
    output chunk_free_t                                   free_o,
    input  logic                                          edge_valid_i,
    input  rob_edge_t                                     edge_i,
    input  logic                                          flush_valid_i,
    input  node_t                                         flush_src_i,
    output logic                                          flush_done_o,
    input  epoch_t       [     NUM_NODES-1:0]             peer_epoch_i,
    input  logic         [     NUM_NODES-1:0]             peer_sync_i,
    output logic         [   NUM_CLASSES-1:0]             owner_valid_o,
    output node_t        [   NUM_CLASSES-1:0]             owner_node_o,
    // host egress
    output logic                                          m_axis_tvalid_o,
    input  logic                                          m_axis_tready_i,
    output logic         [        HOST_W-1:0]             m_axis_tdata_o,
    output logic         [        KEEP_W-1:0]             m_axis_tkeep_o,
    output logic                                          m_axis_tlast_o,
    output logic         [CLASS_W+NODE_W-1:0]             m_axis_tid_o,
    output node_t                                         m_axis_tdest_o,
    output logic         [         CLASS_W:0]             m_axis_tuser_o,
    output rob_evt_t                                      evt_o
);

  // Tables, named as the registers they show for the bound checkers
  logic [ROB_CHUNKS-1:0] ct_valid_q;
  ctx_t [ROB_CHUNKS-1:0] ct_ctx_q;
  chunk_no_t [ROB_CHUNKS-1:0] ct_chunk_q;
  slot_state_e [ROB_SLOTS-1:0] state_q;
  logic [ROB_SLOTS-1:0] expect_q;
  logic [NUM_CTX-1:0] ready_q;
  logic [NUM_CTX-1:0] head_missing_q;

  // Write streams and header check
  logic [WR_STREAMS-1:0] ws_req;
  logic [WR_STREAMS-1:0] ws_top;
  logic [WR_STREAMS-1:0][HOST_W-1:0] ws_data;
  logic ws_src_busy;
  logic [WR_STREAMS-1:0] ws_grant;
  // Read by the hazard probes of the unit testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [WR_STREAMS-1:0] ws_writing;
  // verilator lint_on UNUSEDSIGNAL
  logic [WR_STREAMS-1:0] ws_complete;
  rslot_t [WR_STREAMS-1:0] ws_slot;
  logic [WR_STREAMS-1:0][BEAT_IDX_W-1:0] ws_beat;
  ctx_t [WR_STREAMS-1:0] ws_ctx;
  logic h_pick_valid;
  ctx_t h_pick_ctx;
  chunk_no_t h_pick_chunk;
  logic h_valid;
  rx_cell_t h_hdr;
  rslot_t h_slot;
  logic h_accept;
  logic h_claim;
  logic h_restart;
  logic h_epoch_bad;
  logic h_oow;
  logic h_no_chunk;
  logic h_late;
  logic h_dup;

  // Returned slots
  logic [3:0] e2_ret;
  ctx_t e2_ctx;
  pchunk_t e2_pchunk;

  // Loss sweep
  ctx_t sw_read_ctx;
  seq_t sw_arrival_edge;
  seq_t sw_sent_edge;
  logic sw_visit;
  ctx_t sw_ctx;
  // E of the visited context, named for the bound formal checkers
  // verilator lint_off UNUSEDSIGNAL
  seq_t sw_e;
  // verilator lint_on UNUSEDSIGNAL
  rslot_t sw_slot;
  logic sw_mark;

  // Release
  logic rel_busy;
  logic b_step;
  ctx_t b_ctx;
  seq_t b_e;
  rslot_t b_slot;
  pchunk_t b_pchunk;
  slot_state_e b_state;
  logic b_next_valid;
  rslot_t b_next_slot;
  logic b_next_fresh;
  logic b_push;
  out_entry_t b_entry;
  logic b_owner_idle;
  logic b_orphan;
  logic desc_re;
  rslot_t desc_slot;
  slot_desc_t desc;
  ctx_write_t e_write;
  logic [NUM_CLASSES-1:0] own_valid;
  node_t [NUM_CLASSES-1:0] own_node;

  // Egress queue and free
  logic q_push;
  out_entry_t q_entry;
  logic [2:0] q_low_room;
  logic [1:0] q_top_room;
  logic fl_room;
  logic q_idle;
  logic rd_valid;
  rslot_t rd_slot;
  logic [BEAT_IDX_W-1:0] rd_beat;
  logic [HOST_W-1:0] rd_data;
  logic out_free_valid;
  ctx_t out_free_ctx;
  pchunk_t out_free_pchunk;
  logic fr_valid;
  ctx_t fr_ctx;
  pchunk_t fr_pchunk;
  logic free_valid_q;
  ctx_t free_ctx_q;
  logic b_pass;
  logic pass_valid_q;
  ctx_t pass_ctx_q;
  pchunk_t free_pchunk_q;
  used_bytes_t free_used;

  // Flush
  node_t fl_src;
  class_t fl_cls;
  logic [1:0] fl_index;
  logic [NUM_NODES-1:0] fl_pend;
  logic fl_pause;
  logic fl_quiet;
  logic fl_owner;
  logic fl_unreleased;
  logic fl_push;
  logic fl_free;
  logic fl_reset;
  logic fl_drop_cell;
  ctx_t fl_ctx;
  cam_t fl_chunk;

  rob_evt_t evt_d;
  rob_evt_t evt_q;

  // ---------------------------------------------------------------------------
  // Arrival: header lookup, checks, then beats into the cell memory
  // ---------------------------------------------------------------------------

  lfa_rob_arrive u_arrive (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rxs_valid_i  (rxs_valid_i),
      .rxs_ready_o  (rxs_ready_o),
      .rxs_sop_i    (rxs_sop_i),
      .rxs_eop_i    (rxs_eop_i),
      .rxs_hdr_i    (rxs_hdr_i),
      .rxs_data_i   (rxs_data_i),
      .pick_valid_o (h_pick_valid),
      .pick_ctx_o   (h_pick_ctx),
      .pick_chunk_o (h_pick_chunk),
      .check_valid_o(h_valid),
      .check_hdr_o  (h_hdr),
      .accept_i     (h_accept),
      .accept_slot_i(h_slot),
      .wr_req_o     (ws_req),
      .wr_top_o     (ws_top),
      .wr_slot_o    (ws_slot),
      .wr_beat_o    (ws_beat),
      .wr_data_o    (ws_data),
      .wr_grant_i   (ws_grant),
      .writing_o    (ws_writing),
      .done_o       (ws_complete),
      .ctx_o        (ws_ctx),
      .flush_src_i  (fl_src),
      .src_busy_o   (ws_src_busy)
  );

  lfa_rob_check u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pick_valid_i    (h_pick_valid),
      .pick_ctx_i      (h_pick_ctx),
      .pick_chunk_i    (h_pick_chunk),
      .check_valid_i   (h_valid),
      .check_hdr_i     (h_hdr),
      .ct_valid_i      (ct_valid_q),
      .ct_ctx_i        (ct_ctx_q),
      .ct_chunk_i      (ct_chunk_q),
      .state_i         (state_q),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_pchunk_i  (alloc_i.pchunk),
      .peer_epoch_i    (peer_epoch_i),
      .peer_sync_i     (peer_sync_i),
      .pend_i          (fl_pend),
      .mark_i          (sw_mark),
      .mark_slot_i     (sw_slot),
      .e_write_i       (e_write),
      .clear_valid_i   (fl_reset),
      .clear_ctx_i     (fl_ctx),
      .sweep_ctx_i     (sw_read_ctx),
      .sweep_evidence_o(sw_arrival_edge),
      .desc_re_i       (desc_re),
      .desc_slot_i     (desc_slot),
      .desc_o          (desc),
      .used_re_i       (fr_valid),
      .used_pchunk_i   (fr_pchunk),
      .used_o          (free_used),
      .accept_o        (h_accept),
      .claim_o         (h_claim),
      .slot_o          (h_slot),
      .restart_o       (h_restart),
      .epoch_bad_o     (h_epoch_bad),
      .oow_o           (h_oow),
      .no_chunk_o      (h_no_chunk),
      .late_o          (h_late),
      .dup_o           (h_dup)
  );

  lfa_rob_cellmem u_cellmem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(rd_valid),
      .rd_slot_i (rd_slot),
      .rd_beat_i (rd_beat),
      .rd_data_o (rd_data),
      .wr_valid_i(ws_req),
      .wr_top_i  (ws_top),
      .wr_slot_i (ws_slot),
      .wr_beat_i (ws_beat),
      .wr_data_i (ws_data),
      .wr_grant_o(ws_grant)
  );

  // ---------------------------------------------------------------------------
  // Sent edges, returned slots and the loss sweep
  // ---------------------------------------------------------------------------

  lfa_rob_edge u_edge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .edge_valid_i    (edge_valid_i),
      .edge_i          (edge_i),
      .ct_valid_i      (ct_valid_q),
      .ct_ctx_i        (ct_ctx_q),
      .ct_chunk_i      (ct_chunk_q),
      .state_i         (state_q),
      .pend_i          (fl_pend),
      .claim_i         (h_claim),
      .claim_slot_i    (h_slot),
      .clear_valid_i   (fl_reset),
      .clear_ctx_i     (fl_ctx),
      .sweep_ctx_i     (sw_read_ctx),
      .sweep_evidence_o(sw_sent_edge),
      .ret_o           (e2_ret),
      .ret_ctx_o       (e2_ctx),
      .ret_pchunk_o    (e2_pchunk)
  );

  lfa_rob_sweep u_sweep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .loss_timeout_i(cfg_i.loss_timeout),
      .ct_valid_i    (ct_valid_q),
      .ct_ctx_i      (ct_ctx_q),
      .ct_chunk_i    (ct_chunk_q),
      .state_i       (state_q),
      .expect_i      (expect_q),
      .pend_i        (fl_pend),
      .alloc_valid_i (alloc_valid_i),
      .alloc_pchunk_i(alloc_i.pchunk),
      .read_ctx_o    (sw_read_ctx),
      .arrival_edge_i(sw_arrival_edge),
      .sent_edge_i   (sw_sent_edge),
      .ret_i         (e2_ret),
      .ret_pchunk_i  (e2_pchunk),
      .visit_valid_o (sw_visit),
      .visit_ctx_o   (sw_ctx),
      .visit_e_o     (sw_e),
      .visit_slot_o  (sw_slot),
      .mark_o        (sw_mark)
  );

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------

  lfa_rob_release u_release (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .weight_i            (cfg_i.egress_weight),
      .owner_idle_timeout_i(cfg_i.owner_idle_timeout),
      .ready_i             (ready_q),
      .ct_valid_i          (ct_valid_q),
      .ct_ctx_i            (ct_ctx_q),
      .ct_chunk_i          (ct_chunk_q),
      .state_i             (state_q),
      .expect_i            (expect_q),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_i             (alloc_i),
      .low_room_i          (q_low_room),
      .top_room_i          (q_top_room),
      .pause_i             (fl_pause),
      .own_clear_i         (fl_push),
      .own_clear_cls_i     (fl_cls),
      .desc_re_o           (desc_re),
      .desc_slot_o         (desc_slot),
      .desc_i              (desc),
      .e_write_o           (e_write),
      .busy_o              (rel_busy),
      .b_step_o            (b_step),
      .b_ctx_o             (b_ctx),
      .b_e_o               (b_e),
      .b_slot_o            (b_slot),
      .b_pchunk_o          (b_pchunk),
      .b_state_o           (b_state),
      .next_valid_o        (b_next_valid),
      .next_slot_o         (b_next_slot),
      .next_fresh_o        (b_next_fresh),
      .push_o              (b_push),
      .entry_o             (b_entry),
      .own_valid_o         (own_valid),
      .own_node_o          (own_node),
      .owner_idle_o        (b_owner_idle),
      .orphan_o            (b_orphan)
  );

  // ---------------------------------------------------------------------------
  // Egress queue, reader and host port
  // ---------------------------------------------------------------------------

  assign q_push = b_push || fl_push;

  always_comb begin
    q_entry = b_entry;
    if (fl_push) begin
      q_entry = '0;
      q_entry.op = OUT_NULL;
      q_entry.last = 1'b1;
      q_entry.cut = 1'b1;
      q_entry.cls = fl_cls;
      q_entry.src = fl_src;
    end
  end

  lfa_rob_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_id_i      (cfg_i.node_id),
      .push_valid_i   (q_push),
      .push_i         (q_entry),
      .low_room_o     (q_low_room),
      .top_room_o     (q_top_room),
      .idle_o         (q_idle),
      .rd_valid_o     (rd_valid),
      .rd_slot_o      (rd_slot),
      .rd_beat_o      (rd_beat),
      .rd_data_i      (rd_data),
      .free_valid_o   (out_free_valid),
      .free_ctx_o     (out_free_ctx),
      .free_pchunk_o  (out_free_pchunk),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tid_o   (m_axis_tid_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o)
  );

  // A chunk is cleared and returned only once its last cell has been read
  assign fr_valid = out_free_valid || fl_free;
  assign fr_ctx = fl_free ? fl_ctx : out_free_ctx;
  assign fr_pchunk = fl_free ? fl_chunk.pchunk : out_free_pchunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= fr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fr_valid) begin
      free_ctx_q <= fr_ctx;
      free_pchunk_q <= fr_pchunk;
    end
  end

  // A chunk stops being held for egrant when E passes its end, and a flushed one when it is
  // discarded. Its free comes later, once its last cell has been read out.
  assign b_pass = b_step && (b_e[1:0] == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
      pass_ctx_q   <= '0;
    end else begin
      pass_valid_q <= b_pass || fl_free;
      if (b_pass || fl_free) begin
        pass_ctx_q <= fl_free ? fl_ctx : b_ctx;
      end
    end
  end

  assign pass_valid_o = pass_valid_q;
  assign pass_ctx_o = pass_ctx_q;
  assign free_valid_o = free_valid_q;
  assign free_o.ctx = free_ctx_q;
  assign free_o.pchunk = free_pchunk_q;
  assign free_o.used_bytes = free_used;

  // ---------------------------------------------------------------------------
  // Restart flush
  // ---------------------------------------------------------------------------

  assign fl_ctx = voq_of(fl_src, fl_cls);

  // The source's chunks are found in the chunk table; E has passed the slots
  // of the head chunk that lie below its expected slot
  always_comb begin
    logic [SLOTS_PER_CHUNK-1:0] bits;
    fl_chunk = '0;
    for (int p = ROB_CHUNKS - 1; p >= 0; p--) begin
      if (ct_valid_q[p] && ct_ctx_q[p] == fl_ctx) begin
        fl_chunk.hit = 1'b1;
        fl_chunk.pchunk = pchunk_t'(p);
      end
    end
    bits = chunk_bits(expect_q, fl_chunk.pchunk);
    fl_unreleased = state_q[slot_of(fl_chunk.pchunk, fl_index)] == SLOT_ARRIVED &&
        !((|bits) && fl_index < expect_index(bits));
  end

  assign fl_quiet = !rel_busy && q_idle && !ws_src_busy;
  assign fl_owner = own_valid[fl_cls] && own_node[fl_cls] == fl_src;

  // The null beat goes into the queue of its own class
  assign fl_room  = (fl_cls == 2'd3) ? (q_top_room != '0) : (q_low_room != '0);

  lfa_rob_flush u_flush (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_valid_i(flush_valid_i),
      .flush_src_i  (flush_src_i),
      .flush_done_o (flush_done_o),
      .pend_o       (fl_pend),
      .pause_o      (fl_pause),
      .src_o        (fl_src),
      .cls_o        (fl_cls),
      .index_o      (fl_index),
      .quiet_i      (fl_quiet),
      .owner_i      (fl_owner),
      .room_i       (fl_room),
      .chunks_i     (fl_chunk.hit),
      .unreleased_i (fl_unreleased),
      .push_o       (fl_push),
      .free_o       (fl_free),
      .drop_o       (fl_drop_cell),
      .reset_o      (fl_reset)
  );

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  lfa_rob_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (h_accept),
      .accept_slot_i  (h_slot),
      .complete_i     (ws_complete),
      .complete_slot_i(ws_slot),
      .complete_ctx_i (ws_ctx),
      .mark_i         (sw_mark),
      .mark_slot_i    (sw_slot),
      .mark_ctx_i     (sw_ctx),
      .ret_i          (e2_ret),
      .ret_ctx_i      (e2_ctx),
      .ret_pchunk_i   (e2_pchunk),
      .step_i         (b_step),
      .step_ctx_i     (b_ctx),
      .step_slot_i    (b_slot),
      .next_valid_i   (b_next_valid),
      .next_slot_i    (b_next_slot),
      .next_fresh_i   (b_next_fresh),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_i        (alloc_i),
      .free_valid_i   (fr_valid),
      .free_pchunk_i  (fr_pchunk),
      .flush_free_i   (fl_free),
      .flush_reset_i  (fl_reset),
      .flush_ctx_i    (fl_ctx),
      .ct_valid_o     (ct_valid_q),
      .ct_ctx_o       (ct_ctx_q),
      .ct_chunk_o     (ct_chunk_q),
      .state_o        (state_q),
      .expect_o       (expect_q),
      .ready_o        (ready_q),
      .head_missing_o (head_missing_q)
  );

  assign owner_valid_o = own_valid;
  assign owner_node_o  = own_node;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_comb begin
    evt_d = '0;
    evt_d.restart_drop = h_restart;
    evt_d.epoch_drop = h_epoch_bad;
    evt_d.out_of_window = h_oow;
    evt_d.no_chunk = h_no_chunk;
    evt_d.late_drop = h_late;
    evt_d.duplicate = h_dup;
    evt_d.lost_cell = sw_mark;
    if (b_push && b_entry.op == OUT_DATA) begin
      evt_d.cell_out[b_entry.cls] = 1'b1;
    end

    // Every packet end counts, a null beat that cuts a packet short included
    if (q_push && q_entry.op != OUT_NONE && q_entry.last) begin
      evt_d.pkt_out[q_entry.cls] = 1'b1;
    end
    evt_d.cut_short   = (b_push && b_entry.cut) || fl_push;
    evt_d.restart_cut = fl_push;
    evt_d.owner_idle  = b_owner_idle;
    evt_d.orphan_drop = b_orphan;
    evt_d.flush_drop  = fl_drop_cell;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_stream_assert
    `LFA_ASSERT_HANDSHAKE(a_rxs_data, rxs_valid_i[w], rxs_ready_o[w], rxs_data_i[w], clk_i, rst_ni)
  end

  `LFA_ASSERT(a_alloc_unused, !alloc_valid_i || !ct_valid_q[alloc_i.pchunk], clk_i, rst_ni)
  `LFA_ASSERT(a_free_valid, !fr_valid || ct_valid_q[fr_pchunk], clk_i, rst_ni)
  `LFA_ASSERT(a_free_not_filling, !fr_valid || (state_q[slot_of(fr_pchunk, 2'd0
              )] != SLOT_FILLING && state_q[slot_of(fr_pchunk, 2'd1
              )] != SLOT_FILLING && state_q[slot_of(fr_pchunk, 2'd2
              )] != SLOT_FILLING && state_q[slot_of(fr_pchunk, 2'd3)] != SLOT_FILLING), clk_i,
              rst_ni)
  `LFA_ASSERT(a_one_free, !(out_free_valid && fl_free), clk_i, rst_ni)
  `LFA_ASSERT(a_one_pass, !(b_pass && fl_free), clk_i, rst_ni)
  `LFA_ASSERT(a_flush_one_push, !(fl_push && b_push), clk_i, rst_ni)
  `LFA_ASSERT(a_ready_settled, !b_step || ready_q[b_ctx], clk_i, rst_ni)
  `LFA_ASSERT(a_commit_expected, !b_step || expect_q[b_slot], clk_i, rst_ni)
  `LFA_ASSERT(
      a_commit_head,
      !b_step || (ct_valid_q[b_pchunk] && ct_ctx_q[b_pchunk] == b_ctx && ct_chunk_q[b_pchunk] == b_e[SEQ_W-1:2] && b_slot == slot_of(
      b_pchunk, b_e[1:0])), clk_i, rst_ni)
  `LFA_ASSERT(a_alloc_head_clash,
              !(alloc_valid_i && head_missing_q[alloc_i.ctx] && b_step && b_ctx == alloc_i.ctx),
              clk_i, rst_ni)
  `LFA_ASSERT(a_expect_set_free,
              !(b_next_valid && fr_valid && b_next_slot[ROB_SLOT_W-1:2] == fr_pchunk), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // Chunks of a context come in order: with its head granted, the chunk before
  // a new grant is still held
  logic alloc_before_hit;
  logic alloc_same_hit;
  assign alloc_before_hit = cam_hit(
      ct_valid_q, ct_ctx_q, ct_chunk_q, alloc_i.ctx, alloc_i.chunk_no - chunk_no_t'(1)
  );
  assign alloc_same_hit = cam_hit(ct_valid_q, ct_ctx_q, ct_chunk_q, alloc_i.ctx, alloc_i.chunk_no);
  `LFA_ASSERT(
      a_alloc_in_order,
      !alloc_valid_i || head_missing_q[alloc_i.ctx] || alloc_before_hit || (b_step && b_ctx == alloc_i.ctx && b_next_fresh),
      clk_i, rst_ni)
  `LFA_ASSERT(a_alloc_unique, !alloc_valid_i || !alloc_same_hit, clk_i, rst_ni)

  // A context that holds no chunk is waiting for the grant of its head chunk
  logic alloc_ctx_held;
  always_comb begin
    alloc_ctx_held = 1'b0;
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      alloc_ctx_held = alloc_ctx_held || (ct_valid_q[p] && ct_ctx_q[p] == alloc_i.ctx);
    end
  end
  `LFA_ASSERT(a_alloc_head_missing,
              !alloc_valid_i || alloc_ctx_held || head_missing_q[alloc_i.ctx], clk_i, rst_ni)

  // The ready bit is kept by events only; the sweep's visit checks it against
  // its definition, except while the context is being committed
  `LFA_ASSERT(a_ready_exact,
              !sw_visit || (rel_busy && b_ctx == sw_ctx) || ready_q[sw_ctx] == slot_done(
              state_q[sw_slot]), clk_i, rst_ni)

  // A loss is marked no earlier than the loss timeout after the evidence for
  // the expected cell appeared, taken from the submodules' reference copies
  logic [31:0] now_q;
  logic [NUM_CTX-1:0] evidence_q;
  seq_t [NUM_CTX-1:0] e_seen_q;
  logic [NUM_CTX-1:0][31:0] wait_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      evidence_q <= '0;
      e_seen_q <= '0;
      wait_start_q <= '0;
    end else begin
      now_q <= now_q + 32'd1;
      for (int c = 0; c < NUM_CTX; c++) begin
        logic evidence;
        seq_t e;
        e = u_check.e_model_q[c];
        evidence = seq_lt(e, u_check.evidence_model_q[c]) || seq_lt(e, u_edge.sent_model_q[c]);
        if (evidence && !(evidence_q[c] && e_seen_q[c] == e)) begin
          wait_start_q[c] <= now_q;
        end
        evidence_q[c] <= evidence;
        e_seen_q[c]   <= e;
      end
    end
  end

  `LFA_ASSERT(
      a_loss_not_early,
      !sw_mark || (evidence_q[sw_ctx] && now_q - wait_start_q[sw_ctx] >= 32'(cfg_i.loss_timeout)),
      clk_i, rst_ni)
  `LFA_ASSERT(a_expect_head, !sw_visit || !head_missing_q[sw_ctx], clk_i, rst_ni)
`endif

  `LFA_ASSERT_KNOWN(a_out_known, {rxs_ready_o, free_valid_o, flush_done_o, owner_valid_o, evt_o,
                                  m_axis_tvalid_o}, clk_i, rst_ni)
  `LFA_COVER(c_late_same_cycle, h_late && sw_mark && sw_slot == h_slot, clk_i, rst_ni)
  `LFA_COVER(c_return_in_packet, b_step && b_state == SLOT_RETURNED && own_valid[voq_class(b_ctx)],
             clk_i, rst_ni)
  `LFA_COVER(c_next_granted_now, b_next_valid && b_next_fresh, clk_i, rst_ni)
  `LFA_COVER(c_both_streams_done, &ws_complete, clk_i, rst_ni)
  `LFA_COVER(c_owner_idle, b_owner_idle, clk_i, rst_ni)

endmodule
