// Reorder and reassembly at egress. Arriving cells are matched to their chunk
// through the chunk table, checked against the context's window and slot state,
// and written into the egress cell memory; the egress side walks each context's
// head chunk in sequence order and releases whole cells, cut-through per packet,
// while a background sweep turns a cell that is missing on evidence into a loss.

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

  localparam int unsigned DESC_W = $bits(slot_desc_t);


  function automatic rslot_t slot_of(pchunk_t pchunk, logic [1:0] index);
    return {pchunk, index};
  endfunction

  function automatic seq_t seq_max(seq_t a, seq_t b);
    return seq_lt(a, b) ? b : a;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // chunk table and chunk lists
  logic [ROB_CHUNKS-1:0] ct_valid_q, ct_valid_d;
  ctx_t [ROB_CHUNKS-1:0] ct_ctx_q, ct_ctx_d;
  chunk_no_t [ROB_CHUNKS-1:0] ct_chunk_q, ct_chunk_d;
  pchunk_t [ROB_CHUNKS-1:0] ct_next_q, ct_next_d;
  used_bytes_t [ROB_CHUNKS-1:0] used_q, used_d;

  // contexts
  seq_t [NUM_CTX-1:0] e_q, e_d;
  seq_t [NUM_CTX-1:0] ev_q, ev_d;
  pchunk_t [NUM_CTX-1:0] head_q, head_d;
  pchunk_t [NUM_CTX-1:0] tail_q, tail_d;
  logic [NUM_CTX-1:0] list_q, list_d;
  logic [NUM_CTX-1:0] ready_q, ready_d;
  logic [NUM_CTX-1:0] drop_q, drop_d;

  // slots
  slot_state_e [ROB_SLOTS-1:0] state_q, state_d;

  // egress class owners
  logic [NUM_CLASSES-1:0] own_valid_q, own_valid_d;
  node_t [NUM_CLASSES-1:0] own_node_q, own_node_d;
  timer_t [NUM_CLASSES-1:0] idle_cnt_q;
  logic [NUM_CLASSES-1:0] owner_ready;
  logic [NUM_CLASSES-1:0] idle_expired;

  // write streams and header check
  logic [WR_STREAMS-1:0] ws_req;
  logic [WR_STREAMS-1:0] ws_grant;
  logic [WR_STREAMS-1:0] ws_writing;
  logic [WR_STREAMS-1:0] ws_complete;
  rslot_t [WR_STREAMS-1:0] ws_slot;
  logic [WR_STREAMS-1:0][BEAT_IDX_W-1:0] ws_beat;
  ctx_t [WR_STREAMS-1:0] ws_ctx;
  seq_t [WR_STREAMS-1:0] ws_seq;
  logic h_pick_valid;
  ctx_t h_pick_ctx;
  chunk_no_t h_pick_chunk;
  cam_t h_pick_cam;
  logic h_valid;
  rx_cell_t h_hdr;
  cam_t h_cam_q;
  ctx_t h_ctx;
  rslot_t h_slot;
  slot_state_e h_state;
  logic h_hit;
  logic h_restart;
  logic h_epoch_bad;
  logic h_oow;
  logic h_late;
  logic h_dup;
  logic h_accept;
  logic h_claim;

  // edge pipeline
  logic e1_valid_q;
  rob_edge_t e1_q;
  cam_t e1_cam;
  logic [3:0] e1_mask;
  logic e2_valid_q;
  rob_edge_t e2_q;
  cam_t e2_cam_q;
  logic [3:0] e2_mask_q;
  logic e2_live;
  logic [3:0] e2_ret;

  // loss sweep
  logic sw_visit;
  ctx_t sw_ctx;
  seq_t sw_e;
  rslot_t sw_slot;
  logic sw_waiting;
  logic sw_expired;
  logic sw_mark;

  // release
  logic a_enable;
  logic a_valid;
  ctx_t a_ctx;
  logic a_idle;
  logic [NUM_CLASSES-1:0] class_busy;
  logic b_valid_q;
  logic b_idle_q;
  ctx_t b_ctx_q;
  rslot_t b_slot_q;
  pchunk_t b_pchunk_q;
  slot_desc_t b_desc;
  slot_state_e b_state;
  class_t b_cls;
  node_t b_node;
  logic b_own;
  seq_t b_e;
  logic b_step;
  logic b_ready_next;
  logic b_push;
  out_entry_t b_entry;

  // egress queue and free
  logic q_push;
  out_entry_t q_entry;
  logic [2:0] q_room;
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
  logic pop_valid;
  ctx_t pop_ctx;
  logic free_valid_q;
  chunk_free_t free_q;

  // flush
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
  pchunk_t fl_pchunk;

  rob_evt_t evt_d;
  rob_evt_t evt_q;

  // Chunk table lookup; at most one entry can match
  function automatic cam_t cam_lookup(logic [ROB_CHUNKS-1:0] valid, ctx_t [ROB_CHUNKS-1:0] ctxs,
                                      chunk_no_t [ROB_CHUNKS-1:0] chunks, ctx_t ctx,
                                      chunk_no_t chunk);
    cam_t result;
    result = '0;
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      if (valid[p] && ctxs[p] == ctx && chunks[p] == chunk) begin
        result.hit = 1'b1;
        result.pchunk = result.pchunk | pchunk_t'(p);
      end
    end
    return result;
  endfunction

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
      .pick_valid_o (h_pick_valid),
      .pick_ctx_o   (h_pick_ctx),
      .pick_chunk_o (h_pick_chunk),
      .check_valid_o(h_valid),
      .check_hdr_o  (h_hdr),
      .accept_i     (h_accept),
      .accept_slot_i(h_slot),
      .wr_req_o     (ws_req),
      .wr_slot_o    (ws_slot),
      .wr_beat_o    (ws_beat),
      .wr_grant_i   (ws_grant),
      .writing_o    (ws_writing),
      .done_o       (ws_complete),
      .ctx_o        (ws_ctx),
      .seq_o        (ws_seq)
  );

  assign h_pick_cam = cam_lookup(ct_valid_q, ct_ctx_q, ct_chunk_q, h_pick_ctx, h_pick_chunk);

  always_ff @(posedge clk_i) begin
    if (h_pick_valid) begin
      h_cam_q <= h_pick_cam;
    end
  end

  // Checks in order of precedence; a table change since the lookup counts as a miss
  assign h_ctx = voq_of(h_hdr.src, h_hdr.cls);
  assign h_slot = slot_of(h_cam_q.pchunk, h_hdr.seq[1:0]);
  assign h_state = state_q[h_slot];
  assign h_hit = h_cam_q.hit && ct_valid_q[h_cam_q.pchunk] && ct_ctx_q[h_cam_q.pchunk] == h_ctx
      && ct_chunk_q[h_cam_q.pchunk] == h_hdr.seq[SEQ_W-1:2];

  always_comb begin
    seq_t offset;
    offset = h_hdr.seq - e_q[h_ctx];
    h_restart = !peer_sync_i[h_hdr.src] || fl_pend[h_hdr.src];
    h_epoch_bad = !h_restart && (h_hdr.epoch != peer_epoch_i[h_hdr.src]);
    h_oow = !h_restart && !h_epoch_bad && (offset >= seq_t'(WINDOW_CELLS));
  end

  // A header that would take its slot, before the sweep has its say
  assign h_claim = h_valid && !h_restart && !h_epoch_bad && !h_oow && h_hit
      && (h_state == SLOT_EMPTY);

  always_comb begin
    h_late = 1'b0;
    h_dup = 1'b0;
    h_accept = 1'b0;
    if (h_valid && !h_restart && !h_epoch_bad && !h_oow && h_hit) begin
      h_late = (h_state == SLOT_LOST) || (sw_mark && sw_slot == h_slot);
      h_dup = !h_late && (h_state != SLOT_EMPTY);
      h_accept = !h_late && !h_dup;
    end
  end

  lfa_ram_1r1w #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk_i  (clk_i),
      .we_i   (h_accept),
      .waddr_i(h_slot),
      .wdata_i({h_hdr.len_m1, h_hdr.first, h_hdr.last, h_hdr.aborted}),
      .re_i   (a_valid),
      .raddr_i(slot_of(head_q[a_ctx], e_q[a_ctx][1:0])),
      .rdata_o(b_desc)
  );

  lfa_rob_cellmem u_cellmem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(rd_valid),
      .rd_slot_i (rd_slot),
      .rd_beat_i (rd_beat),
      .rd_data_o (rd_data),
      .wr_valid_i(ws_req),
      .wr_slot_i (ws_slot),
      .wr_beat_i (ws_beat),
      .wr_data_i (rxs_data_i),
      .wr_grant_o(ws_grant)
  );

  // ---------------------------------------------------------------------------
  // Sent edges and returned sequence numbers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= edge_valid_i;
      e2_valid_q <= e1_valid_q;
    end
  end

  always_comb begin
    e1_cam = cam_lookup(ct_valid_q, ct_ctx_q, ct_chunk_q, e1_q.ctx, e1_q.skip[SEQ_W-1:2]);
    for (int i = 0; i < 4; i++) begin
      e1_mask[i] = seq_lt(e1_q.skip, e1_q.sent) && (2'(i) >= e1_q.skip[1:0]) &&
          ((e1_q.sent[SEQ_W-1:2] != e1_q.skip[SEQ_W-1:2]) || (2'(i) < e1_q.sent[1:0]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (edge_valid_i) begin
      e1_q <= edge_i;
    end
    if (e1_valid_q) begin
      e2_q <= e1_q;
      e2_cam_q <= e1_cam;
      e2_mask_q <= e1_mask;
    end
  end

  assign e2_live = e2_valid_q && !fl_pend[voq_node(e2_q.ctx)];

  always_comb begin
    logic hit;
    hit = e2_live && e2_cam_q.hit && ct_valid_q[e2_cam_q.pchunk]
        && ct_ctx_q[e2_cam_q.pchunk] == e2_q.ctx
        && ct_chunk_q[e2_cam_q.pchunk] == e2_q.skip[SEQ_W-1:2];
    for (int i = 0; i < 4; i++) begin
      e2_ret[i] = hit && e2_mask_q[i] && state_q[slot_of(e2_cam_q.pchunk, 2'(i))] == SLOT_EMPTY &&
          !(h_claim && h_slot == slot_of(e2_cam_q.pchunk, 2'(i)));
    end
  end

  // ---------------------------------------------------------------------------
  // Loss sweep
  // ---------------------------------------------------------------------------

  assign sw_e = e_q[sw_ctx];
  assign sw_slot = slot_of(head_q[sw_ctx], sw_e[1:0]);
  // Waiting on evidence: the expected slot is allocated and empty, and a later cell was sent
  always_comb begin
    logic allocated;
    logic evidence;
    allocated = list_q[sw_ctx] && ct_chunk_q[head_q[sw_ctx]] == sw_e[SEQ_W-1:2];
    evidence = seq_lt(sw_e, ev_q[sw_ctx]);
    sw_waiting = sw_visit && !fl_pend[voq_node(sw_ctx)] && allocated &&
        state_q[sw_slot] == SLOT_EMPTY && evidence;
  end

  // A slot returned in the same cycle was never sent, so the return wins over the loss
  assign sw_mark = sw_waiting && sw_expired
      && !(e2_ret[sw_e[1:0]] && e2_cam_q.pchunk == head_q[sw_ctx]);

  lfa_rob_sweep u_sweep (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .loss_timeout_i (cfg_i.loss_timeout),
      .visit_valid_o  (sw_visit),
      .visit_ctx_o    (sw_ctx),
      .visit_e_i      (sw_e),
      .visit_waiting_i(sw_waiting),
      .visit_marked_i (sw_mark),
      .expired_o      (sw_expired),
      .forget_valid_i (fl_reset),
      .forget_node_i  (fl_src)
  );

  // ---------------------------------------------------------------------------
  // Release: A picks a context, B commits its expected cell
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_busy[c] = b_valid_q && (b_ctx_q[CLASS_W-1:0] == class_t'(c));
    end
  end

  assign a_enable = !fl_pause && (q_room > 3'(b_valid_q));

  lfa_rob_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (cfg_i.egress_weight),
      .ready_i       (ready_q),
      .own_valid_i   (own_valid_q),
      .own_node_i    (own_node_q),
      .idle_expired_i(idle_expired),
      .class_busy_i  (class_busy),
      .enable_i      (a_enable),
      .sel_valid_o   (a_valid),
      .sel_ctx_o     (a_ctx),
      .sel_idle_o    (a_idle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid) begin
      b_idle_q <= a_idle;
      b_ctx_q <= a_ctx;
      b_slot_q <= slot_of(head_q[a_ctx], e_q[a_ctx][1:0]);
      b_pchunk_q <= head_q[a_ctx];
    end
  end

  assign b_state = state_q[b_slot_q];
  assign b_cls = voq_class(b_ctx_q);
  assign b_node = voq_node(b_ctx_q);
  assign b_own = own_valid_q[b_cls] && own_node_q[b_cls] == b_node;
  assign b_e = e_q[b_ctx_q];
  assign b_step = b_valid_q && !b_idle_q;

  // Commit decision
  always_comb begin
    b_entry = '0;
    b_entry.op = OUT_NONE;
    b_entry.slot = b_slot_q;
    b_entry.len_m1 = b_desc.len_m1;
    b_entry.cls = b_cls;
    b_entry.src = b_node;
    b_entry.free = b_step && (b_e[1:0] == 2'd3);
    b_entry.free_ctx = b_ctx_q;
    b_entry.free_pchunk = b_pchunk_q;
    if (b_valid_q && b_idle_q) begin
      b_entry.op   = OUT_NULL;
      b_entry.last = 1'b1;
      b_entry.cut  = 1'b1;
    end else if (b_step && b_state == SLOT_LOST && b_own) begin
      b_entry.op   = OUT_NULL;
      b_entry.last = 1'b1;
      b_entry.cut  = 1'b1;
    end else if (b_step && b_state == SLOT_ARRIVED && (b_own || b_desc.first)) begin
      b_entry.op   = OUT_DATA;
      b_entry.last = b_desc.last || b_desc.aborted;
      b_entry.cut  = b_desc.aborted;
    end
    b_push = b_valid_q && (b_entry.op != OUT_NONE || b_entry.free);
  end

  // Ready again after this cell: the next slot, in this chunk or at the start of
  // the next one in the list, has already settled
  always_comb begin
    logic [1:0] next_index;
    pchunk_t next_head;
    next_index = b_e[1:0] + 2'd1;
    next_head  = head_d[b_ctx_q];
    if (next_index != 2'd0) begin
      b_ready_next = slot_done(state_d[slot_of(b_pchunk_q, next_index)]);
    end else begin
      b_ready_next = list_d[b_ctx_q] && ct_valid_q[next_head]
          && ct_chunk_q[next_head] == b_e[SEQ_W-1:2] + chunk_no_t'(1)
          && slot_done(state_d[slot_of(next_head, 2'd0)]);
    end
  end

  // Owner idle timers
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_ready[c] = ready_q[voq_of(own_node_q[c], class_t'(c))];
      idle_expired[c] = own_valid_q[c] && !owner_ready[c]
          && (idle_cnt_q[c] >= cfg_i.owner_idle_timeout);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!own_valid_q[c] || owner_ready[c] || (b_step && b_cls == class_t'(c))) begin
          idle_cnt_q[c] <= '0;
        end else if (idle_cnt_q[c] != '1) begin
          idle_cnt_q[c] <= idle_cnt_q[c] + timer_t'(1);
        end
      end
    end
  end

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
      .room_o         (q_room),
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

  // The head moves on when the expected number leaves a chunk, but the chunk
  // itself is cleared and returned only once its last cell has been read.
  assign pop_valid = (b_step && b_e[1:0] == 2'd3) || fl_free;
  assign pop_ctx = fl_free ? fl_ctx : b_ctx_q;

  assign fr_valid = out_free_valid || fl_free;
  assign fr_ctx = fl_free ? fl_ctx : out_free_ctx;
  assign fr_pchunk = fl_free ? fl_pchunk : out_free_pchunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= fr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fr_valid) begin
      free_q.ctx <= fr_ctx;
      free_q.pchunk <= fr_pchunk;
      free_q.used_bytes <= used_q[fr_pchunk];
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_o = free_q;

  // ---------------------------------------------------------------------------
  // Restart flush
  // ---------------------------------------------------------------------------

  assign fl_ctx = voq_of(fl_src, fl_cls);
  assign fl_pchunk = head_q[fl_ctx];

  always_comb begin
    fl_quiet = !b_valid_q && q_idle;
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (ws_writing[w] && voq_node(ws_ctx[w]) == fl_src) begin
        fl_quiet = 1'b0;
      end
    end
    fl_owner = own_valid_q[fl_cls] && own_node_q[fl_cls] == fl_src;
    fl_unreleased = state_q[slot_of(fl_pchunk, fl_index)] == SLOT_ARRIVED &&
        !seq_lt({ct_chunk_q[fl_pchunk], fl_index}, e_q[fl_ctx]);
  end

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
      .room_i       (q_room != '0),
      .chunks_i     (list_q[fl_ctx]),
      .unreleased_i (fl_unreleased),
      .push_o       (fl_push),
      .free_o       (fl_free),
      .drop_o       (fl_drop_cell),
      .reset_o      (fl_reset)
  );

  // ---------------------------------------------------------------------------
  // Table updates
  // ---------------------------------------------------------------------------

  // Slot states
  always_comb begin
    state_d = state_q;
    if (h_accept) begin
      state_d[h_slot] = SLOT_FILLING;
    end
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (ws_complete[w]) begin
        state_d[ws_slot[w]] = SLOT_ARRIVED;
      end
    end
    if (sw_mark) begin
      state_d[sw_slot] = SLOT_LOST;
    end
    for (int i = 0; i < 4; i++) begin
      if (e2_ret[i]) begin
        state_d[slot_of(e2_cam_q.pchunk, 2'(i))] = SLOT_RETURNED;
      end
    end
    if (fr_valid) begin
      for (int i = 0; i < 4; i++) begin
        state_d[slot_of(fr_pchunk, 2'(i))] = SLOT_EMPTY;
      end
    end
  end

  // Chunk table, chunk lists and bytes per chunk
  always_comb begin
    ct_valid_d = ct_valid_q;
    ct_ctx_d = ct_ctx_q;
    ct_chunk_d = ct_chunk_q;
    ct_next_d = ct_next_q;
    used_d = used_q;
    head_d = head_q;
    tail_d = tail_q;
    list_d = list_q;
    if (h_accept) begin
      used_d[h_cam_q.pchunk] = used_q[h_cam_q.pchunk] + used_bytes_t'(h_hdr.len_m1)
          + used_bytes_t'(1);
    end
    if (fr_valid) begin
      ct_valid_d[fr_pchunk] = 1'b0;
    end
    if (pop_valid) begin
      if (head_q[pop_ctx] == tail_q[pop_ctx]) begin
        list_d[pop_ctx] = 1'b0;
      end else begin
        head_d[pop_ctx] = ct_next_q[head_q[pop_ctx]];
      end
    end
    if (alloc_valid_i) begin
      ct_valid_d[alloc_i.pchunk] = 1'b1;
      ct_ctx_d[alloc_i.pchunk] = alloc_i.ctx;
      ct_chunk_d[alloc_i.pchunk] = alloc_i.chunk_no;
      used_d[alloc_i.pchunk] = '0;
      if (list_d[alloc_i.ctx]) begin
        ct_next_d[tail_d[alloc_i.ctx]] = alloc_i.pchunk;
      end else begin
        head_d[alloc_i.ctx] = alloc_i.pchunk;
        list_d[alloc_i.ctx] = 1'b1;
      end
      tail_d[alloc_i.ctx] = alloc_i.pchunk;
    end
  end

  // Context records
  always_comb begin
    e_d = e_q;
    ev_d = ev_q;
    ready_d = ready_q;
    drop_d = drop_q;
    own_valid_d = own_valid_q;
    own_node_d = own_node_q;

    // evidence edges
    if (h_accept) begin
      ev_d[h_ctx] = seq_max(ev_d[h_ctx], h_hdr.seq + seq_t'(1));
    end
    if (e2_live) begin
      ev_d[e2_q.ctx] = seq_max(ev_d[e2_q.ctx], e2_q.sent);
    end

    // expected cell settled
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (ws_complete[w] && list_q[ws_ctx[w]]
          && head_q[ws_ctx[w]] == ws_slot[w][ROB_SLOT_W-1:2]
          && e_q[ws_ctx[w]] == ws_seq[w]) begin
        ready_d[ws_ctx[w]] = 1'b1;
      end
    end
    if (sw_mark) begin
      ready_d[sw_ctx] = 1'b1;
    end
    if (list_q[e2_q.ctx] && head_q[e2_q.ctx] == e2_cam_q.pchunk && e2_ret[e_q[e2_q.ctx][1:0]]) begin
      ready_d[e2_q.ctx] = 1'b1;
    end

    // commit
    if (b_step) begin
      e_d[b_ctx_q] = b_e + seq_t'(1);
      ready_d[b_ctx_q] = b_ready_next;
    end
    if (b_valid_q && b_idle_q) begin
      own_valid_d[b_cls] = 1'b0;
      drop_d[b_ctx_q] = 1'b1;
    end else if (b_step && b_state == SLOT_LOST) begin
      own_valid_d[b_cls] = own_valid_q[b_cls] && !b_own;
      drop_d[b_ctx_q] = 1'b1;
    end else if (b_step && b_state == SLOT_ARRIVED) begin
      if (b_own) begin
        own_valid_d[b_cls] = !(b_desc.last || b_desc.aborted);
      end else if (b_desc.first) begin
        drop_d[b_ctx_q] = 1'b0;
        own_valid_d[b_cls] = !(b_desc.last || b_desc.aborted);
        own_node_d[b_cls] = b_node;
      end else begin
        drop_d[b_ctx_q] = 1'b1;
      end
    end

    // flush
    if (fl_push) begin
      own_valid_d[fl_cls] = 1'b0;
    end
    if (fl_free) begin
      ready_d[fl_ctx] = 1'b0;
    end
    if (fl_reset) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        e_d[voq_of(fl_src, class_t'(c))] = '0;
        ev_d[voq_of(fl_src, class_t'(c))] = '0;
        ready_d[voq_of(fl_src, class_t'(c))] = 1'b0;
        drop_d[voq_of(fl_src, class_t'(c))] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_valid_q <= '0;
      ct_ctx_q <= '0;
      ct_chunk_q <= '0;
      ct_next_q <= '0;
      used_q <= '0;
      e_q <= '0;
      ev_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      list_q <= '0;
      ready_q <= '0;
      drop_q <= '0;
      state_q <= '{default: SLOT_EMPTY};
      own_valid_q <= '0;
      own_node_q <= '0;
    end else begin
      ct_valid_q <= ct_valid_d;
      ct_ctx_q <= ct_ctx_d;
      ct_chunk_q <= ct_chunk_d;
      ct_next_q <= ct_next_d;
      used_q <= used_d;
      e_q <= e_d;
      ev_q <= ev_d;
      head_q <= head_d;
      tail_q <= tail_d;
      list_q <= list_d;
      ready_q <= ready_d;
      drop_q <= drop_d;
      state_q <= state_d;
      own_valid_q <= own_valid_d;
      own_node_q <= own_node_d;
    end
  end

  assign owner_valid_o = own_valid_q;
  assign owner_node_o  = own_node_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_comb begin
    evt_d = '0;
    if (h_valid) begin
      evt_d.restart_drop = h_restart;
      evt_d.epoch_drop = h_epoch_bad;
      evt_d.out_of_window = h_oow;
      evt_d.no_chunk = !h_restart && !h_epoch_bad && !h_oow && !h_hit;
      evt_d.late_drop = h_late;
      evt_d.duplicate = h_dup;
    end
    evt_d.lost_cell = sw_mark;
    if (b_push && b_entry.op == OUT_DATA) begin
      evt_d.cell_out[b_cls] = 1'b1;
    end

    // Every packet end counts, a null beat that cuts a packet short included
    if (q_push && q_entry.op != OUT_NONE && q_entry.last) begin
      evt_d.pkt_out[q_entry.cls] = 1'b1;
    end
    evt_d.cut_short   = (b_push && b_entry.cut) || fl_push;
    evt_d.owner_idle  = b_valid_q && b_idle_q;
    evt_d.orphan_drop = b_step && b_state == SLOT_ARRIVED && !b_own && !b_desc.first;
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
  `LFA_ASSERT(
      a_alloc_in_order,
      !(alloc_valid_i && list_q[alloc_i.ctx]) || alloc_i.chunk_no == ct_chunk_q[tail_q[alloc_i.ctx]] + chunk_no_t'(1),
      clk_i, rst_ni)
  `LFA_ASSERT(
      a_pop_head,
      !pop_valid || (list_q[pop_ctx] && head_q[pop_ctx] == (fl_free ? fl_pchunk : b_pchunk_q)),
      clk_i, rst_ni)
  `LFA_ASSERT(a_free_valid, !fr_valid || ct_valid_q[fr_pchunk], clk_i, rst_ni)
  `LFA_ASSERT(a_free_not_filling, !fr_valid || (state_q[slot_of(fr_pchunk, 2'd0
              )] != SLOT_FILLING && state_q[slot_of(fr_pchunk, 2'd1
              )] != SLOT_FILLING && state_q[slot_of(fr_pchunk, 2'd2
              )] != SLOT_FILLING && state_q[slot_of(fr_pchunk, 2'd3)] != SLOT_FILLING), clk_i,
              rst_ni)
  `LFA_ASSERT(a_one_free, !(out_free_valid && fl_free), clk_i, rst_ni)
  `LFA_ASSERT(a_commit_settled, !b_step || slot_done(b_state), clk_i, rst_ni)
  `LFA_ASSERT(a_flush_one_push, !(fl_push && b_push), clk_i, rst_ni)
  `LFA_ASSERT(a_ready_settled, !b_step || ready_q[b_ctx_q], clk_i, rst_ni)

`ifndef SYNTHESIS
  // The ready bit is kept by events only; the sweep's context is checked against its definition
  logic sw_ready_now;
  logic sw_head_current;
  assign sw_head_current = list_q[sw_ctx] && ct_chunk_q[head_q[sw_ctx]] == sw_e[SEQ_W-1:2];
  assign sw_ready_now = sw_head_current && slot_done(state_q[sw_slot]);
  `LFA_ASSERT(a_ready_exact,
              !sw_visit || (b_valid_q && b_ctx_q == sw_ctx) || ready_q[sw_ctx] == sw_ready_now,
              clk_i, rst_ni)
`endif

  `LFA_ASSERT_KNOWN(a_out_known, {rxs_ready_o, free_valid_o, flush_done_o, owner_valid_o, evt_o,
                                  m_axis_tvalid_o}, clk_i, rst_ni)
  `LFA_COVER(c_late_same_cycle, h_late && sw_mark && sw_slot == h_slot, clk_i, rst_ni)
  `LFA_COVER(c_return_in_packet, b_step && b_state == SLOT_RETURNED && b_own, clk_i, rst_ni)
  `LFA_COVER(c_class_insert, a_valid && voq_class(a_ctx) == 2'd3 && |own_valid_q[2:0], clk_i,
             rst_ni)
  `LFA_COVER(c_owner_idle, b_valid_q && b_idle_q, clk_i, rst_ni)

endmodule
