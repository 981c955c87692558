// Transmit side of one fabric link.
//
// The link state, the park handshake and the two transmit queues sit in their
// own modules. After reset and link-up we first send the fill words. Then we
// choose what starts at each cell boundary, a pending link-local cell first,
// then the class 3 queue head, then the lower queue head, and send it one word
// per cycle through lfa_ltx_frame. While the class 3 head waits for its first
// row, no lower cell starts. Cells killed by link-down or a received LINK_INIT
// are not sent, but we still drain their buffer rows once the read streams
// have written them, so every slot read finishes. A cell taken from a queue
// stays pending until its first word is on offer. While the block is
// disabled or its peer cleared, a queued or pending cell is killed the same
// way and gives back its link credit.
//
// The park handshake runs on the free clock. While the link is parked
// everything else here stops on a gated clock.

`include "lfa_assert.svh"

module lfa_ltx_link
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       enable_i,
    input  logic      [  NUM_NODES-1:0]                peer_mask_i,
    // gasket
    input  logic                                       link_up_i,
    output logic                                       tx_valid_o,
    input  logic                                       tx_ready_i,
    output logic      [     LINK_W-1:0]                tx_data_o,
    // lrx
    input  logic                                       link_msg_valid_i,
    input  link_msg_t                                  link_msg_i,
    input  logic      [NUM_CLASSES-1:0][   LCNT_W-1:0] rx_limit_i,
    output logic                                       link_clear_o,
    output logic                                       link_ready_o,
    // shared timers
    input  logic                                       sync_tick_i,
    input  logic                                       init_tick_i,
    // park control
    input  logic                                       park_req_i,
    output logic                                       parked_o,
    output logic                                       park_done_o,
    output logic                                       unpark_done_o,
    output logic                                       park_retry_o,
    // first word of a data cell moved
    output logic                                       cell_out_o,
    output logic                                       pkt_out_o,
    output class_t                                     cell_cls_o,
    // data cells discarded for the disable or a peer clear
    output logic      [            1:0]                restart_drop_o,
    // commit from the dispatcher
    input  logic                                       commit_i,
    input  commit_t                                    commit_entry_i,
    input  logic                                       commit_off_i,
    // state for the dispatcher
    output logic                                       usable_o,
    output logic      [      KINDS-1:0][BACKLOG_W-1:0] backlog_o,
    output logic      [      KINDS-1:0]                queue_room_o,
    output logic      [      KINDS-1:0][ROW_CNT_W-1:0] rows_free_o,
    output logic      [      KINDS-1:0][ REGION_W-1:0] tail_row_o,
    output logic      [NUM_CLASSES-1:0][   ROOM_W-1:0] room_o,
    output logic      [NUM_CLASSES-1:0]                any_credit_o,
    // transmit buffer write from the read streams
    input  logic                                       wr_valid_i,
    input  logic      [      ROW_W-1:0]                wr_row_i,
    input  logic      [     HOST_W-1:0]                wr_data_i
);

  logic link_is_up;
  logic clear;
  logic settled;
  logic msg_credit;
  logic msg_park_ack;
  logic msg_unpark_ack;
  logic credit_home;
  logic credit_pending;
  start_e local_start;
  logic [HDR_W-1:0] local_hdr;
  logic fill_pending;
  logic fill;

  logic park_active;
  logic quiet;
  logic park_send;
  logic park_wait;
  logic park_go;
  logic drained;
  logic gate_en;
  logic gclk;
  logic frame_busy;

  commit_t [KINDS-1:0] kind_head;
  logic [KINDS-1:0] kind_valid;
  logic [KINDS-1:0] kind_kill;
  logic [KINDS-1:0] kind_live;
  logic [KINDS-1:0] kind_off;
  logic [KINDS-1:0] kind_drop;
  logic [KINDS-1:0] kind_refund;
  logic [KINDS-1:0][BACKLOG_W-1:0] kind_words;
  logic [KINDS-1:0][REGION_W-1:0] kind_row;
  logic [KINDS-1:0][ROW_CNT_W-1:0] kind_filled;
  logic [KINDS-1:0] kind_commit;
  logic [KINDS-1:0] kind_pop;
  logic [KINDS-1:0] kind_wr;
  logic [KINDS-1:0][BEAT_CNT_W-1:0] kind_release;
  logic head_upper;
  logic overtaken_q;
  commit_t head;
  logic head_valid;
  logic head_kill;
  logic head_live;
  logic head_off;
  logic head_drop;
  logic head_refund;
  logic [ROW_CNT_W-1:0] head_filled;
  logic head_written;
  logic cur_upper_q;
  logic [BACKLOG_W-1:0] cur_left_q;
  logic [ROW_CNT_W-1:0] cur_filled;
  logic [REGION_W-1:0] cur_row;
  logic release_upper;

  logic cur_active_q;
  logic cur_local_q;
  logic cur_data_q;
  logic cur_kill_q;
  logic cur_tag_q;
  logic [WORD_W-1:0] cur_word_q;
  logic [WORD_W-1:0] cur_last_q;
  logic [31:0] cur_hdr_hi_q;
  logic [BEAT_CNT_W-1:0] cur_beats_q;
  logic [8:0] cur_rem_q;

  start_e start;
  logic [HDR_W-1:0] start_hdr;
  logic space;
  logic cur_kill_now;
  logic cur_payload;
  logic [WORD_W-1:0] payload_idx;
  logic [ROW_CNT_W-1:0] row_offset;
  logic payload_ready;
  logic step;
  logic finish;
  logic [BEAT_CNT_W-1:0] release_rows;
  logic emit;
  logic frame_space;
  logic pop;

  logic frame_started;
  logic frame_started_tag;
  logic [PENDING-1:0] started_now;
  logic [PENDING-1:0] slot_kill;
  logic [PENDING-1:0] slot_free;
  logic new_tag;
  logic cur_purge;
  logic [2:0] refund;
  class_t [2:0] refund_cls;
  logic [2:0][COST_W-1:0] refund_cost;
  logic [2:0] refund_started;

  word_req_t req;
  logic [ROW_W-1:0] req_row;
  logic [3:0] keep_bytes;

  lfa_ltx_link_state #(
      .LINK(LINK)
  ) u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .link_msg_valid_i(link_msg_valid_i),
      .link_msg_i      (link_msg_i),
      .rx_limit_i      (rx_limit_i),
      .link_clear_o    (link_clear_o),
      .link_ready_o    (link_ready_o),
      .sync_tick_i     (sync_tick_i),
      .init_tick_i     (init_tick_i),
      .fill_sent_i     (fill),
      .fill_pending_o  (fill_pending),
      .quiet_i         (quiet),
      .park_send_i     (park_send),
      .park_wait_i     (park_wait),
      .unpark_done_i   (unpark_done_o),
      .gate_en_i       (gate_en),
      .msg_park_ack_o  (msg_park_ack),
      .msg_unpark_ack_o(msg_unpark_ack),
      .link_is_up_o    (link_is_up),
      .clear_o         (clear),
      .settled_o       (settled),
      .msg_credit_o    (msg_credit),
      .room_o          (room_o),
      .any_credit_o    (any_credit_o),
      .credit_home_o   (credit_home),
      .commit_i        (commit_i),
      .commit_cls_i    (commit_entry_i.cls),
      .commit_cost_i   (commit_entry_i.cost),
      .refund_i        (refund),
      .refund_cls_i    (refund_cls),
      .refund_cost_i   (refund_cost),
      .refund_started_i(refund_started),
      .start_i         (start),
      .head_cls_i      (head.cls),
      .head_cost_i     (head.cost),
      .local_start_o   (local_start),
      .credit_pending_o(credit_pending),
      .local_hdr_o     (local_hdr)
  );

  assign usable_o = settled && park_active;

  // The park handshake waits until the link holds no cell
  assign drained  = credit_home && !head_valid && !cur_active_q && !commit_i;

  lfa_ltx_park u_park (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .link_is_up_i    (link_is_up),
      .clear_i         (clear),
      .init_tick_i     (init_tick_i),
      .park_req_i      (park_req_i),
      .parked_o        (parked_o),
      .park_done_o     (park_done_o),
      .unpark_done_o   (unpark_done_o),
      .park_retry_o    (park_retry_o),
      .msg_park_ack_i  (msg_park_ack),
      .msg_unpark_ack_i(msg_unpark_ack),
      .park_start_i    (start == START_PARK),
      .drained_i       (drained),
      .active_o        (park_active),
      .quiet_o         (quiet),
      .park_send_o     (park_send),
      .park_wait_o     (park_wait),
      .park_go_o       (park_go),
      .cur_active_i    (cur_active_q),
      .frame_busy_i    (frame_busy),
      .gate_en_o       (gate_en),
      .gclk_o          (gclk)
  );

  // Transmit queues, classes 0 to 2 and class 3 with the end-to-end control cells
  for (genvar kind = 0; kind < KINDS; kind++) begin : g_queue
    assign kind_commit[kind] = commit_i && ((commit_entry_i.cls == class_t'(NUM_CLASSES - 1)) ==
                                            (kind == UPPER));
    assign kind_pop[kind] = pop && (head_upper == (kind == UPPER));
    assign kind_wr[kind] = wr_valid_i && (wr_row_i[ROW_W-1] == (kind == UPPER));
    assign kind_release[kind] = (release_upper == (kind == UPPER)) ? release_rows : '0;

    lfa_ltx_queue #(
        .DEPTH((kind == UPPER) ? UPPER_QUEUE : LINK_QUEUE)
    ) u_queue (
        .clk_i         (clk_i),
        .gclk_i        (gclk),
        .gate_en_i     (gate_en),
        .rst_ni        (rst_ni),
        .link_up_i     (link_up_i),
        .clear_i       (clear),
        .enable_i      (enable_i),
        .peer_mask_i   (peer_mask_i),
        .commit_i      (kind_commit[kind]),
        .commit_entry_i(commit_entry_i),
        .commit_off_i  (commit_off_i),
        .queue_room_o  (queue_room_o[kind]),
        .words_o       (kind_words[kind]),
        .rows_free_o   (rows_free_o[kind]),
        .tail_row_o    (tail_row_o[kind]),
        .head_o        (kind_head[kind]),
        .head_valid_o  (kind_valid[kind]),
        .head_kill_o   (kind_kill[kind]),
        .head_live_o   (kind_live[kind]),
        .head_off_o    (kind_off[kind]),
        .head_drop_o   (kind_drop[kind]),
        .head_refund_o (kind_refund[kind]),
        .pop_i         (kind_pop[kind]),
        .release_rows_i(kind_release[kind]),
        .head_row_o    (kind_row[kind]),
        .filled_o      (kind_filled[kind]),
        .wr_valid_i    (kind_wr[kind])
    );
  end

  // Words ahead of a new class 3 cell, and ahead of a new lower cell. An
  // overtaken lower head goes before class 3, so then both see every word.
  assign backlog_o[LOWER] = cur_left_q + kind_words[UPPER] + kind_words[LOWER];
  assign backlog_o[UPPER] = overtaken_q ? backlog_o[LOWER] : cur_left_q + kind_words[UPPER];

  // The class 3 queue is served first, but a lower head is overtaken by one
  // class 3 data cell at most, so that the sent edge of its VOQ, which already
  // counts it, stays well ahead of the loss timeout at the destination.
  assign head_upper = kind_valid[UPPER] && !(overtaken_q && kind_valid[LOWER]);

  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      overtaken_q <= 1'b0;
    end else if (kind_pop[LOWER]) begin
      overtaken_q <= 1'b0;
    end else if (start == START_QUEUE && head_upper && head.data && kind_valid[LOWER]) begin
      overtaken_q <= 1'b1;
    end
  end
  assign head = kind_head[head_upper];
  assign head_valid = |kind_valid;
  assign head_kill = kind_kill[head_upper];
  assign head_live = |kind_live;
  assign head_off = kind_off[head_upper];
  assign head_drop = kind_drop[head_upper];
  assign head_refund = kind_refund[head_upper];
  assign head_filled = kind_filled[head_upper];
  assign head_written = kind_wr[head_upper];
  assign cur_filled = kind_filled[cur_upper_q];
  assign cur_row = kind_row[cur_upper_q];

  // Cell boundary choice. A data cell may start while its first row is being
  // written, because word 1 reads that row no earlier than the next cycle.
  assign space = frame_space;

  always_comb begin
    start = START_NONE;
    fill  = 1'b0;
    if (!cur_active_q) begin
      if (head_valid && head_kill) begin
        if (!head.data || head_filled >= ROW_CNT_W'(head.beats)) begin
          start = START_DRAIN;
        end
      end else if (link_up_i && space) begin
        if (fill_pending) begin
          fill = 1'b1;
        end else if (local_start != START_NONE) begin
          start = local_start;
        end else if (head_valid && (!head.data || head_filled != '0 || head_written)) begin
          start = START_QUEUE;
        end else if (credit_pending) begin
          start = START_CREDIT;
        end
      end
    end
  end

  assign start_hdr = (start == START_QUEUE) ? head.hdr : local_hdr;

  // Pending queue cells, at most the cell in transmission and the one before
  // it. A slot is killed while the block is disabled or its peer cleared,
  // unless its first word goes on offer in that cycle.
  logic [PENDING-1:0] pend_valid_q;
  logic [PENDING-1:0] pend_off_q;
  logic [PENDING-1:0] pend_refund_q;
  logic [PENDING-1:0] pend_data_q;
  node_t [PENDING-1:0] pend_peer_q;
  class_t [PENDING-1:0] pend_cls_q;
  logic [PENDING-1:0][COST_W-1:0] pend_cost_q;
  logic [PENDING-1:0] pend_off_now;
  logic alloc;
  logic pend_en;
  logic pend_clk;

  assign alloc = start == START_QUEUE;

  always_comb begin
    for (int slot = 0; slot < PENDING; slot++) begin
      started_now[slot] = frame_started && frame_started_tag == 1'(slot);
      pend_off_now[slot] = !enable_i || !peer_mask_i[pend_peer_q[slot]];
      slot_kill[slot] = pend_valid_q[slot] && pend_off_q[slot] && !started_now[slot] && link_up_i;
      slot_free[slot] = !pend_valid_q[slot] || started_now[slot] || slot_kill[slot];
    end
  end

  assign new_tag = !slot_free[0];
  assign pend_en = (gate_en && (alloc || pend_valid_q != '0)) || !rst_ni;

  lfa_clk_gate u_pend_gate (
      .clk_i    (clk_i),
      .en_i     (pend_en),
      .test_en_i(1'b0),
      .gclk_o   (pend_clk)
  );

  always_ff @(posedge pend_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= '0;
      pend_off_q    <= '0;
      pend_refund_q <= '0;
      pend_data_q   <= '0;
      pend_peer_q   <= '0;
      pend_cls_q    <= '0;
      pend_cost_q   <= '0;
    end else begin
      for (int slot = 0; slot < PENDING; slot++) begin
        if (!link_up_i) begin
          pend_valid_q[slot] <= 1'b0;
        end else if (alloc && new_tag == 1'(slot)) begin
          pend_valid_q[slot]  <= 1'b1;
          pend_off_q[slot]    <= head_off;
          pend_refund_q[slot] <= 1'b1;
          pend_data_q[slot]   <= head.data;
          pend_peer_q[slot]   <= hdr_peer(head.hdr);
          pend_cls_q[slot]    <= head.cls;
          pend_cost_q[slot]   <= head.cost;
        end else if (started_now[slot] || slot_kill[slot]) begin
          pend_valid_q[slot] <= 1'b0;
        end else begin
          pend_off_q[slot] <= pend_off_q[slot] || pend_off_now[slot];
          if (clear) begin
            pend_refund_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Link credit back for killed cells: a drained queue entry, and each killed
  // pending slot, whose cell was also counted as started
  always_comb begin
    refund[0] = start == START_DRAIN && head_refund;
    refund_cls[0] = head.cls;
    refund_cost[0] = head.cost;
    refund_started[0] = 1'b0;
    for (int slot = 0; slot < PENDING; slot++) begin
      refund[slot+1] = slot_kill[slot] && pend_refund_q[slot];
      refund_cls[slot+1] = pend_cls_q[slot];
      refund_cost[slot+1] = pend_cost_q[slot];
      refund_started[slot+1] = 1'b1;
    end
  end

  always_comb begin
    restart_drop_o = 2'(start == START_DRAIN && head_drop && head.data);
    for (int slot = 0; slot < PENDING; slot++) begin
      restart_drop_o = restart_drop_o + 2'(slot_kill[slot] && pend_data_q[slot]);
    end
  end

  // Word sequencing
  assign cur_purge = cur_active_q && !cur_local_q && slot_kill[cur_tag_q];
  assign cur_kill_now = cur_kill_q || !link_up_i || cur_purge;
  assign cur_payload = cur_data_q && cur_word_q != cur_last_q;
  assign payload_idx = cur_word_q - WORD_W'(1);
  assign row_offset = ROW_CNT_W'(payload_idx >> LANE_W);
  assign payload_ready = !cur_payload || cur_filled > row_offset;
  assign step = cur_active_q && !cur_kill_now && space && payload_ready;
  assign keep_bytes = (cur_rem_q >= 9'd8) ? 4'd8 : cur_rem_q[3:0];

  always_comb begin
    finish = 1'b0;
    release_rows = '0;
    release_upper = cur_upper_q;
    pop = 1'b0;
    if (start == START_DRAIN) begin
      pop = 1'b1;
      release_rows = head.data ? head.beats : '0;
      release_upper = head_upper;
    end else if (start == START_QUEUE) begin
      pop = 1'b1;
    end else if (cur_active_q && cur_kill_now) begin
      if (!cur_data_q || cur_filled >= ROW_CNT_W'(cur_beats_q)) begin
        finish = 1'b1;
        release_rows = cur_data_q ? cur_beats_q : '0;
      end
    end else if (step && cur_word_q == cur_last_q) begin
      finish = 1'b1;
      release_rows = cur_data_q ? cur_beats_q : '0;
    end
  end

  assign emit = step || fill || (start != START_NONE && start != START_DRAIN);

  always_comb begin
    req = '0;
    req_row = {cur_upper_q, cur_row + REGION_W'(row_offset)};
    if (!cur_active_q) begin
      req.word0 = 1'b1;
      req.data_first = start == START_QUEUE && head.data;
      req.lead = start == START_QUEUE;
      req.pend = start == START_QUEUE;
      req.tag = new_tag;
      req.hdr = fill ? FILL_WORD : start_hdr[63:0];
    end else begin
      req.pend  = !cur_local_q && pend_valid_q[cur_tag_q] && !started_now[cur_tag_q];
      req.tag   = cur_tag_q;
      req.word1 = cur_word_q == WORD_W'(1);
      req.last  = cur_word_q == cur_last_q;
      req.read  = cur_payload;
      req.lane  = payload_idx[LANE_W-1:0];
      req.hdr   = {32'd0, cur_hdr_hi_q};
      if (cur_payload) begin
        req.keep = 8'((9'(1) << keep_bytes) - 9'd1);
      end
    end
  end

  // Cell in transmission. The gate runs from the root clock and also waits for
  // the parked link clock.
  logic cur_en;
  logic cur_clk;

  assign cur_en = (gate_en && (cur_active_q || (start != START_NONE && start != START_DRAIN))) ||
      !rst_ni;

  lfa_clk_gate u_cur_gate (
      .clk_i    (clk_i),
      .en_i     (cur_en),
      .test_en_i(1'b0),
      .gclk_o   (cur_clk)
  );

  always_ff @(posedge cur_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_local_q  <= 1'b0;
      cur_data_q   <= 1'b0;
      cur_kill_q   <= 1'b0;
      cur_tag_q    <= 1'b0;
      cur_word_q   <= '0;
      cur_last_q   <= '0;
      cur_hdr_hi_q <= '0;
      cur_beats_q  <= '0;
      cur_rem_q    <= '0;
      cur_upper_q  <= 1'b0;
      cur_left_q   <= '0;
    end else if (!cur_active_q) begin
      if (start != START_NONE && start != START_DRAIN) begin
        cur_active_q <= 1'b1;
        cur_local_q  <= start != START_QUEUE;
        cur_data_q   <= start == START_QUEUE && head.data;
        cur_kill_q   <= 1'b0;
        cur_tag_q    <= new_tag;
        cur_word_q   <= WORD_W'(1);
        cur_last_q   <= start == START_QUEUE ? head.words - WORD_W'(1) : WORD_W'(1);
        cur_hdr_hi_q <= start_hdr[95:64];
        cur_beats_q  <= head.beats;
        cur_rem_q    <= 9'(head.len_m1) + 9'd1;
        cur_upper_q  <= start == START_QUEUE && head_upper;
        cur_left_q   <= start == START_QUEUE ? BACKLOG_W'(head.words) - BACKLOG_W'(1) : '0;
      end
    end else begin
      if (!link_up_i || cur_purge) begin
        cur_kill_q <= 1'b1;
      end
      if (step) begin
        cur_word_q <= cur_word_q + WORD_W'(1);
        if (cur_payload) begin
          cur_rem_q <= cur_rem_q - 9'(keep_bytes);
        end
        if (!cur_local_q) begin
          cur_left_q <= cur_left_q - BACKLOG_W'(1);
        end
      end
      if (finish) begin
        cur_active_q <= 1'b0;
        cur_kill_q   <= 1'b0;
        cur_left_q   <= '0;
      end
    end
  end

  lfa_ltx_frame u_frame (
      .clk_i        (gclk),
      .free_clk_i   (clk_i),
      .clk_en_i     (gate_en),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up_i),
      .req_valid_i  (emit),
      .req_i        (req),
      .req_row_i    (req_row),
      .space_o      (frame_space),
      .busy_o       (frame_busy),
      .wr_valid_i   (wr_valid_i),
      .wr_row_i     (wr_row_i),
      .wr_data_i    (wr_data_i),
      .tx_valid_o   (tx_valid_o),
      .tx_ready_i   (tx_ready_i),
      .tx_data_o    (tx_data_o),
      .kill_i       (slot_kill),
      .started_o    (frame_started),
      .started_tag_o(frame_started_tag),
      .cell_out_o   (cell_out_o),
      .pkt_out_o    (pkt_out_o),
      .cell_cls_o   (cell_cls_o)
  );

  // Assertions
  `LFA_ASSERT(a_live_queue_up, !head_live || link_is_up, clk_i, rst_ni)
  `LFA_ASSERT(
      a_gate_open_when_busy,
      gate_en || !(clear || commit_i || wr_valid_i || msg_credit || fill || start != START_NONE || head_valid || tx_valid_o),
      clk_i, rst_ni)
  `LFA_ASSERT(a_parked_link_idle, !parked_o || (!head_valid && !usable_o), clk_i, rst_ni)
  `LFA_ASSERT(a_no_data_while_quiet,
              !(quiet && (start == START_QUEUE || start == START_CREDIT || start == START_SYNC)),
              clk_i, rst_ni)
  `LFA_ASSERT(a_park_only_when_drained, !park_go || (!head_valid && !cur_active_q), clk_i, rst_ni)
  `LFA_ASSERT(a_backlog_bound,
              backlog_o[LOWER] < BACKLOG_W'(2 * (COMMIT_THRESHOLD + 2 * CELL_GRANULES + 2)), clk_i,
              rst_ni)
  // The last word of a cell leaves with one word left to count
  `LFA_ASSERT(a_left_ends,
              !(finish && !cur_kill_now && !cur_local_q) || cur_left_q == BACKLOG_W'(1), clk_i,
              rst_ni)
  `LFA_COVER(c_kill_in_flight, cur_active_q && cur_data_q && !link_up_i, clk_i, rst_ni)
  `LFA_ASSERT(a_pending_slot_free, !alloc || slot_free != '0, clk_i, rst_ni)
  `LFA_ASSERT(a_start_not_killed, !alloc || !head_kill, clk_i, rst_ni)
  `LFA_ASSERT(a_started_pending, !frame_started || pend_valid_q[frame_started_tag], clk_i, rst_ni)
  `LFA_ASSERT(a_drop_bound, !(refund[0] && refund[1] && refund[2]), clk_i, rst_ni)
  // A pending cell of a peer found off is gone by the next cycle, never started
  for (genvar slot = 0; slot < PENDING; slot++) begin : g_pend_check
    `LFA_ASSERT_NEXT(a_off_pending_gone,
                     pend_valid_q[slot] && pend_off_q[slot] && !started_now[slot] && !(alloc && new_tag == 1'(slot)),
                     !pend_valid_q[slot], clk_i, rst_ni)
  end
  `LFA_COVER(c_kill_ready_low, start == START_DRAIN && head_drop && tx_valid_o && !tx_ready_i,
             clk_i, rst_ni)
  `LFA_COVER(c_purge_current, cur_purge && !tx_ready_i, clk_i, rst_ni)
  `LFA_COVER(c_purge_previous, slot_kill != '0 && !cur_purge, clk_i, rst_ni)
  `LFA_COVER(c_peer_kill, enable_i && (slot_kill != '0 || (start == START_DRAIN && head_drop)),
             clk_i, rst_ni)
  `LFA_ASSERT(
      a_overtake_once,
      !(start == START_QUEUE && head_upper && head.data && overtaken_q && kind_valid[LOWER]),
      clk_i, rst_ni)
  `LFA_ASSERT(a_overtaken_queued, !overtaken_q || kind_valid[LOWER], clk_i, rst_ni)
  `LFA_COVER(c_upper_overtakes, start == START_QUEUE && head_upper && kind_valid[LOWER], clk_i,
             rst_ni)
  `LFA_COVER(c_overtaken_goes, start == START_QUEUE && !head_upper && kind_valid[UPPER], clk_i,
             rst_ni)
  `LFA_COVER(
      c_upper_waits_rows,
      !cur_active_q && kind_valid[UPPER] && kind_valid[LOWER] && kind_head[UPPER].data && head_filled == '0 && !head_written,
      clk_i, rst_ni)

endmodule
