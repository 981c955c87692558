// Transmit side of one fabric link.
//
// The link state, the park handshake and the transmit queue sit in their own
// modules. Here we choose what starts at each cell boundary, a pending
// link-local cell first, then the queue head, and send it one word per cycle
// through lfa_ltx_frame. Cells killed by link-down or a received LINK_INIT are
// not sent, but we still drain their buffer rows once the read streams have
// written them, so every slot read finishes.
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
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // gasket
    input  logic                                    link_up_i,
    output logic                                    tx_valid_o,
    input  logic                                    tx_ready_i,
    output logic      [     LINK_W-1:0]             tx_data_o,
    // lrx
    input  logic                                    link_msg_valid_i,
    input  link_msg_t                               link_msg_i,
    input  logic      [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_i,
    output logic                                    link_clear_o,
    output logic                                    link_ready_o,
    // shared timers
    input  logic                                    sync_tick_i,
    input  logic                                    init_tick_i,
    // park control
    input  logic                                    park_req_i,
    output logic                                    parked_o,
    output logic                                    park_done_o,
    output logic                                    unpark_done_o,
    output logic                                    park_retry_o,
    // commit from the dispatcher
    input  logic                                    commit_i,
    input  commit_t                                 commit_entry_i,
    // state for the dispatcher
    output logic                                    usable_o,
    output logic      [  BACKLOG_W-1:0]             backlog_o,
    output logic                                    queue_room_o,
    output logic      [  ROW_CNT_W-1:0]             rows_free_o,
    output logic      [      ROW_W-1:0]             tail_row_o,
    output logic      [NUM_CLASSES-1:0][ROOM_W-1:0] room_o,
    output logic      [NUM_CLASSES-1:0]             any_credit_o,
    // transmit buffer write from the read streams
    input  logic                                    wr_valid_i,
    input  logic      [      ROW_W-1:0]             wr_row_i,
    input  logic      [     HOST_W-1:0]             wr_data_i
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

  logic park_active;
  logic quiet;
  logic park_send;
  logic park_wait;
  logic park_go;
  logic drained;
  logic gate_en;
  logic gclk;
  logic frame_busy;

  commit_t head;
  logic head_valid;
  logic head_kill;
  logic head_live;
  logic [ROW_W-1:0] head_row;
  logic [ROW_CNT_W-1:0] filled;

  logic cur_active_q;
  logic cur_local_q;
  logic cur_data_q;
  logic cur_kill_q;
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
  logic [BACKLOG_W-1:0] drop_words;
  logic emit;
  logic emit_counted;
  logic frame_space;
  logic pop;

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

  lfa_ltx_queue u_queue (
      .clk_i         (clk_i),
      .gclk_i        (gclk),
      .gate_en_i     (gate_en),
      .rst_ni        (rst_ni),
      .link_up_i     (link_up_i),
      .clear_i       (clear),
      .commit_i      (commit_i),
      .commit_entry_i(commit_entry_i),
      .queue_room_o  (queue_room_o),
      .backlog_o     (backlog_o),
      .rows_free_o   (rows_free_o),
      .tail_row_o    (tail_row_o),
      .head_o        (head),
      .head_valid_o  (head_valid),
      .head_kill_o   (head_kill),
      .head_live_o   (head_live),
      .pop_i         (pop),
      .emit_counted_i(emit_counted),
      .drop_words_i  (drop_words),
      .release_rows_i(release_rows),
      .head_row_o    (head_row),
      .filled_o      (filled),
      .wr_valid_i    (wr_valid_i)
  );

  // Cell boundary choice. A data cell may start while its first row is being
  // written, because word 1 reads that row no earlier than the next cycle.
  assign space = frame_space;

  always_comb begin
    start = START_NONE;
    if (!cur_active_q) begin
      if (head_valid && head_kill) begin
        if (!head.data || filled >= ROW_CNT_W'(head.beats)) begin
          start = START_DRAIN;
        end
      end else if (link_up_i && space) begin
        if (local_start != START_NONE) begin
          start = local_start;
        end else if (head_valid && (!head.data || filled != '0 || wr_valid_i)) begin
          start = START_QUEUE;
        end else if (credit_pending) begin
          start = START_CREDIT;
        end
      end
    end
  end

  assign start_hdr = (start == START_QUEUE) ? head.hdr : local_hdr;

  // Word sequencing
  assign cur_kill_now = cur_kill_q || !link_up_i;
  assign cur_payload = cur_data_q && cur_word_q != cur_last_q;
  assign payload_idx = cur_word_q - WORD_W'(1);
  assign row_offset = ROW_CNT_W'(payload_idx >> LANE_W);
  assign payload_ready = !cur_payload || filled > row_offset;
  assign step = cur_active_q && !cur_kill_now && space && payload_ready;
  assign keep_bytes = (cur_rem_q >= 9'd8) ? 4'd8 : cur_rem_q[3:0];

  always_comb begin
    finish = 1'b0;
    release_rows = '0;
    drop_words = '0;
    pop = 1'b0;
    if (start == START_DRAIN) begin
      pop = 1'b1;
      release_rows = head.data ? head.beats : '0;
      drop_words = BACKLOG_W'(head.words);
    end else if (start == START_QUEUE) begin
      pop = 1'b1;
    end else if (cur_active_q && cur_kill_now) begin
      if (!cur_data_q || filled >= ROW_CNT_W'(cur_beats_q)) begin
        finish = 1'b1;
        release_rows = cur_data_q ? cur_beats_q : '0;
        drop_words = cur_local_q ? '0 : BACKLOG_W'(cur_last_q - cur_word_q + WORD_W'(1));
      end
    end else if (step && cur_word_q == cur_last_q) begin
      finish = 1'b1;
      release_rows = cur_data_q ? cur_beats_q : '0;
    end
  end

  assign emit = step || (start != START_NONE && start != START_DRAIN);
  assign emit_counted = (step && !cur_local_q) || start == START_QUEUE;

  always_comb begin
    req = '0;
    req_row = head_row + ROW_W'(row_offset);
    if (!cur_active_q) begin
      req.word0 = 1'b1;
      req.hdr   = start_hdr[63:0];
    end else begin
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
      cur_word_q   <= '0;
      cur_last_q   <= '0;
      cur_hdr_hi_q <= '0;
      cur_beats_q  <= '0;
      cur_rem_q    <= '0;
    end else if (!cur_active_q) begin
      if (start != START_NONE && start != START_DRAIN) begin
        cur_active_q <= 1'b1;
        cur_local_q  <= start != START_QUEUE;
        cur_data_q   <= start == START_QUEUE && head.data;
        cur_kill_q   <= 1'b0;
        cur_word_q   <= WORD_W'(1);
        cur_last_q   <= start == START_QUEUE ? head.words - WORD_W'(1) : WORD_W'(1);
        cur_hdr_hi_q <= start_hdr[95:64];
        cur_beats_q  <= head.beats;
        cur_rem_q    <= 9'(head.len_m1) + 9'd1;
      end
    end else begin
      if (!link_up_i) begin
        cur_kill_q <= 1'b1;
      end
      if (finish) begin
        cur_active_q <= 1'b0;
        cur_kill_q   <= 1'b0;
      end
      if (step) begin
        cur_word_q <= cur_word_q + WORD_W'(1);
        if (cur_payload) begin
          cur_rem_q <= cur_rem_q - 9'(keep_bytes);
        end
      end
    end
  end

  lfa_ltx_frame u_frame (
      .clk_i      (gclk),
      .free_clk_i (clk_i),
      .clk_en_i   (gate_en),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_i),
      .req_valid_i(emit),
      .req_i      (req),
      .req_row_i  (req_row),
      .space_o    (frame_space),
      .busy_o     (frame_busy),
      .wr_valid_i (wr_valid_i),
      .wr_row_i   (wr_row_i),
      .wr_data_i  (wr_data_i),
      .tx_valid_o (tx_valid_o),
      .tx_ready_i (tx_ready_i),
      .tx_data_o  (tx_data_o)
  );

  // Assertions
  `LFA_ASSERT(a_live_queue_up, !head_live || link_is_up, clk_i, rst_ni)
  `LFA_ASSERT(
      a_gate_open_when_busy,
      gate_en || !(clear || commit_i || wr_valid_i || msg_credit || start != START_NONE || head_valid || tx_valid_o),
      clk_i, rst_ni)
  `LFA_ASSERT(a_parked_link_idle, !parked_o || (!head_valid && !usable_o), clk_i, rst_ni)
  `LFA_ASSERT(a_no_data_while_quiet,
              !(quiet && (start == START_QUEUE || start == START_CREDIT || start == START_SYNC)),
              clk_i, rst_ni)
  `LFA_ASSERT(a_park_only_when_drained, !park_go || (!head_valid && !cur_active_q), clk_i, rst_ni)
  `LFA_COVER(c_kill_in_flight, cur_active_q && cur_data_q && !link_up_i, clk_i, rst_ni)

endmodule
