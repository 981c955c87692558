// Transmit side of one fabric link.
//
// Each link runs its own INIT/UP handshake, keeps its per-class credit counts
// and holds a short queue of cells that the dispatcher committed to it. At a
// cell boundary we send a pending link-local cell first, then the queue head,
// one word per cycle through lfa_ltx_frame. Cells killed by link-down or a
// received LINK_INIT are not sent, but we still drain their buffer rows once
// the read streams have written them, so every slot read finishes.
//
// The park handshake runs next to the link state on the free clock. While the
// link is parked everything else here stops on a gated clock.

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

  link_state_e state_q;
  logic init_pending_q;
  logic ack_pending_q;
  logic [LCNT_W-1:0] init_next_q;
  logic [LCNT_W-1:0] init_last_q;
  logic init_sent_q;
  logic [LCNT_W-1:0] ack_echo_q;
  logic credit_force_q;
  logic sync_pending_q;
  logic [1:0] clear_hold_q;
  logic credit_sent_q;
  logic link_clear_q;
  logic msg_init;
  logic msg_ack;
  logic msg_credit;
  logic clear;
  logic kill_now;
  logic credit_pending;

  park_state_e park_q;
  park_state_e park_d;
  logic park_send_q;
  logic park_send_d;
  logic retry_armed_q;
  logic retry_armed_d;
  logic msg_park_ack;
  logic msg_unpark_ack;
  logic retry_due;
  logic drained;
  logic quiet;
  logic park_done;
  logic unpark_done;
  logic park_retry;
  logic gate_en;
  logic gclk;
  logic frame_busy;

  logic [NUM_CLASSES-1:0][LCNT_W-1:0] sent_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] limit_q;
  logic [NUM_CLASSES-1:0][ROOM_W-1:0] room_q;
  logic [NUM_CLASSES-1:0] any_credit_q;
  logic [NUM_CLASSES-1:0][ROOM_W-1:0] room_next;
  logic [NUM_CLASSES-1:0] any_credit_next;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] started_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] adv_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] balance;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] alloc_q;
  logic alloc_valid_q;
  logic limit_dropped_q;

  commit_t [LINK_QUEUE-1:0] queue_q;
  logic [LINK_QUEUE-1:0] kill_q;
  logic [QUEUE_PTR_W-1:0] queue_head_q;
  logic [QUEUE_PTR_W-1:0] queue_tail_q;
  logic [QUEUE_CNT_W-1:0] queue_count_q;
  commit_t head;
  logic head_valid;
  logic head_kill;

  logic [BACKLOG_W-1:0] backlog_q;
  logic [ROW_W-1:0] head_row_q;
  logic [ROW_W-1:0] tail_row_q;
  logic [ROW_CNT_W-1:0] rows_free_q;
  logic [ROW_CNT_W-1:0] filled_q;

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

  function automatic logic [HDR_W-1:0] link_hdr(ctype_e ctype,
                                                logic [NUM_CLASSES-1:0][LCNT_W-1:0] count);
    hdr_link_t hdr;
    hdr = '0;
    hdr.ctype = ctype;
    hdr.link = 8'(LINK);
    hdr.count = count;
    return hdr_seal(hdr);
  endfunction

  // Received link-local cells
  assign msg_init = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_LINK_INIT;
  // An INIT_ACK counts only if it echoes the number of our last LINK_INIT
  assign msg_ack = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_LINK_INIT_ACK &&
      state_q == LS_INIT && init_sent_q && link_msg_i.count[0] == init_last_q;
  assign msg_credit = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_LINK_CREDIT &&
      state_q == LS_UP;
  assign msg_park_ack = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_PARK_ACK &&
      state_q == LS_UP;
  assign msg_unpark_ack = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_UNPARK_ACK &&
      state_q == LS_UP;
  assign clear = msg_init || msg_ack;
  assign kill_now = clear || !link_up_i;

  // lrx returns credit for every cell it forwards, so rx_limit can move at
  // every cell boundary. A LINK_CREDIT therefore never takes two boundaries
  // in a row while other cells wait, to avoid starving data and LINK_SYNC.
  //
  // lrx shows the cleared limit a cycle or two after link_clear, so we hold
  // LINK_CREDIT back for two cycles to avoid advertising the old limit.
  assign credit_pending = state_q == LS_UP && !clear && clear_hold_q == '0 && !quiet &&
      (credit_force_q || adv_q != rx_limit_i);

  // LINK_INIT numbers, clocked only when one is sent or received
  logic init_clk;

  lfa_clk_gate u_init_gate (
      .clk_i    (clk_i),
      .en_i     (msg_init || (start == START_INIT) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (init_clk)
  );

  always_ff @(posedge init_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_next_q <= '0;
      init_last_q <= '0;
      ack_echo_q  <= '0;
    end else begin
      if (msg_init) begin
        ack_echo_q <= link_msg_i.count[0];
      end
      if (start == START_INIT) begin
        init_last_q <= init_next_q;
        init_next_q <= init_next_q + LCNT_W'(1);
      end
    end
  end

  // Link state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= LS_INIT;
      init_pending_q <= 1'b1;
      ack_pending_q  <= 1'b0;
      init_sent_q    <= 1'b0;
      credit_force_q <= 1'b0;
      sync_pending_q <= 1'b0;
      clear_hold_q   <= '0;
      credit_sent_q  <= 1'b0;
      link_clear_q   <= 1'b0;
    end else begin
      clear_hold_q <= {clear_hold_q[0], clear};
      if (start != START_NONE && start != START_DRAIN) begin
        credit_sent_q <= start == START_CREDIT;
      end
      link_clear_q <= clear;

      if (!link_up_i) begin
        state_q <= LS_INIT;
      end else if (msg_ack) begin
        state_q <= LS_UP;
      end

      if (!link_up_i) begin
        init_pending_q <= 1'b1;
      end else if (start == START_INIT) begin
        init_pending_q <= 1'b0;
      end else if (state_q == LS_INIT && init_tick_i) begin
        init_pending_q <= 1'b1;
      end

      if (!link_up_i) begin
        ack_pending_q <= 1'b0;
      end else if (msg_init) begin
        ack_pending_q <= 1'b1;
      end else if (start == START_ACK) begin
        ack_pending_q <= 1'b0;
      end

      if (start == START_INIT) begin
        init_sent_q <= 1'b1;
      end

      if (!link_up_i) begin
        credit_force_q <= 1'b0;
      end else if (msg_ack || (msg_init && state_q == LS_UP) ||
                   (sync_tick_i && state_q == LS_UP) || unpark_done) begin
        credit_force_q <= 1'b1;
      end else if (start == START_CREDIT) begin
        credit_force_q <= 1'b0;
      end

      // No LINK_SYNC from PARK to UNPARK_ACK. PARK goes ahead of a pending one.
      if (!link_up_i || state_q != LS_UP) begin
        sync_pending_q <= 1'b0;
      end else if (quiet) begin
        sync_pending_q <= 1'b0;
      end else if (sync_tick_i) begin
        sync_pending_q <= 1'b1;
      end else if (start == START_SYNC) begin
        sync_pending_q <= 1'b0;
      end
    end
  end

  assign link_clear_o = link_clear_q;
  assign link_ready_o = state_q == LS_UP && link_up_i;
  assign usable_o = state_q == LS_UP && link_up_i && park_q == PS_ACTIVE && !clear &&
      clear_hold_q == '0;

  // Park handshake. PARK goes once the link holds no cell and every class has
  // its whole allocation back. From PARK to UNPARK_ACK the link sends only
  // park and initialisation cells. An answer the state does not wait for is a
  // repeat of an older one and is ignored. A park cell is sent again on the
  // second timer tick after it left, so between one and two LINK_INIT_TIMEOUT.
  always_comb begin
    drained = alloc_valid_q && !head_valid && !cur_active_q && !commit_i;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (balance[cls] != alloc_q[cls]) begin
        drained = 1'b0;
      end
    end
  end

  assign quiet = park_q == PS_PARK_WAIT || park_q == PS_PARKED || park_q == PS_UNPARK_WAIT;
  assign retry_due = init_tick_i && retry_armed_q && !park_send_q;

  always_comb begin
    park_d = park_q;
    park_send_d = park_send_q;
    retry_armed_d = retry_armed_q;
    park_done = 1'b0;
    unpark_done = 1'b0;
    park_retry = 1'b0;

    if (start == START_PARK) begin
      park_send_d   = 1'b0;
      retry_armed_d = 1'b0;
    end else if (init_tick_i && !park_send_q) begin
      retry_armed_d = 1'b1;
    end

    if (!link_up_i || clear) begin
      park_d = PS_ACTIVE;
      park_send_d = 1'b0;
      retry_armed_d = 1'b0;
    end else begin
      unique case (park_q)
        PS_ACTIVE: begin
          if (park_req_i && state_q == LS_UP) begin
            park_d = PS_DRAIN;
          end
        end
        PS_DRAIN: begin
          if (!park_req_i) begin
            park_d = PS_ACTIVE;
          end else if (drained) begin
            park_d = PS_PARK_WAIT;
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
          end
        end
        PS_PARK_WAIT: begin
          if (msg_park_ack) begin
            park_d = PS_PARKED;
            park_send_d = 1'b0;
            park_done = 1'b1;
          end else if (retry_due) begin
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
            park_retry = 1'b1;
          end
        end
        PS_PARKED: begin
          if (!park_req_i) begin
            park_d = PS_UNPARK_WAIT;
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
          end
        end
        PS_UNPARK_WAIT: begin
          if (msg_unpark_ack) begin
            park_d = park_req_i ? PS_DRAIN : PS_ACTIVE;
            park_send_d = 1'b0;
            unpark_done = 1'b1;
          end else if (retry_due) begin
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
            park_retry = 1'b1;
          end
        end
        default: begin
          park_d = PS_ACTIVE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q        <= PS_ACTIVE;
      park_send_q   <= 1'b0;
      retry_armed_q <= 1'b0;
    end else begin
      park_q        <= park_d;
      park_send_q   <= park_send_d;
      retry_armed_q <= retry_armed_d;
    end
  end

  assign parked_o = park_q == PS_PARKED && !cur_active_q && !frame_busy;
  assign park_done_o = park_done;
  assign unpark_done_o = unpark_done;
  assign park_retry_o = park_retry;

  // Parked link clock. The enable looks at the next park state, so the gated
  // logic sees the cycle in which the link leaves PARKED, and it opens at once
  // when link-up falls.
  // A repeated PARK may still be on its way out when PARK_ACK comes, so the
  // clock also runs until the sequencer and the frame are empty.
  assign gate_en = park_q != PS_PARKED || park_d != PS_PARKED || !link_up_i || cur_active_q ||
      frame_busy;

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .gclk_o   (gclk)
  );

  // Credit counters. We hand the dispatcher the largest payload in granules
  // that a data cell of each class may carry, so it needs no adder.
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      balance[cls] = limit_q[cls] - sent_q[cls];
      any_credit_next[cls] = !balance[cls][LCNT_W-1] && balance[cls] != '0;
      if (!any_credit_next[cls]) begin
        room_next[cls] = '0;
      end else if (balance[cls][LCNT_W-2:ROOM_W] != '0 ||
                   balance[cls][ROOM_W-1:0] > ROOM_W'(CELL_GRANULES)) begin
        room_next[cls] = ROOM_W'(CELL_GRANULES);
      end else begin
        room_next[cls] = balance[cls][ROOM_W-1:0] - ROOM_W'(1);
      end
    end
  end

  // Credit counters, clocked only when a count moves or the link is cleared
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] sent_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] limit_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] started_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] adv_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] alloc_d;
  logic alloc_valid_d;
  logic credit_en;
  logic credit_clk;

  always_comb begin
    sent_d = sent_q;
    limit_d = limit_q;
    started_d = started_q;
    adv_d = adv_q;
    alloc_d = alloc_q;
    alloc_valid_d = alloc_valid_q;
    if (clear) begin
      sent_d = '0;
      limit_d = '0;
      started_d = '0;
      adv_d = '0;
      alloc_d = '0;
      alloc_valid_d = 1'b0;
    end else begin
      // The first LINK_CREDIT after a clear gives the allocation that a
      // drained link has back
      if (msg_credit && !alloc_valid_q) begin
        alloc_d = link_msg_i.count;
        alloc_valid_d = 1'b1;
      end
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (commit_i && commit_entry_i.cls == class_t'(cls)) begin
          sent_d[cls] = sent_q[cls] + LCNT_W'(commit_entry_i.cost);
        end
        if (start == START_QUEUE && head.cls == class_t'(cls)) begin
          started_d[cls] = started_q[cls] + LCNT_W'(head.cost);
        end
        if (msg_credit) begin
          limit_d[cls] = link_msg_i.count[cls];
        end
      end
      if (start == START_CREDIT) begin
        adv_d = rx_limit_i;
      end
    end
  end

  // The root clock feeds this gate, so it also waits for the parked link clock
  assign credit_en = (gate_en && (clear || msg_credit || commit_i || start == START_QUEUE ||
                                  start == START_CREDIT || room_next != room_q ||
                                  any_credit_next != any_credit_q)) || !rst_ni;

  lfa_clk_gate u_credit_gate (
      .clk_i    (clk_i),
      .en_i     (credit_en),
      .test_en_i(1'b0),
      .gclk_o   (credit_clk)
  );

  always_ff @(posedge credit_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q        <= '0;
      limit_q       <= '0;
      room_q        <= '0;
      any_credit_q  <= '0;
      started_q     <= '0;
      adv_q         <= '0;
      alloc_q       <= '0;
      alloc_valid_q <= 1'b0;
    end else begin
      sent_q        <= sent_d;
      limit_q       <= limit_d;
      room_q        <= clear ? '0 : room_next;
      any_credit_q  <= clear ? '0 : any_credit_next;
      started_q     <= started_d;
      adv_q         <= adv_d;
      alloc_q       <= alloc_d;
      alloc_valid_q <= alloc_valid_d;
    end
  end

  assign room_o = room_q;
  assign any_credit_o = any_credit_q;

  // Commit queue
  assign head = queue_q[queue_head_q];
  assign head_valid = queue_count_q != '0;
  assign head_kill = kill_q[queue_head_q] || kill_now;

  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q        <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (kill_now) begin
        kill_q <= '1;
      end
      if (commit_i) begin
        kill_q[queue_tail_q] <= kill_now;
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_CNT_W'(commit_i) - QUEUE_CNT_W'(pop);
    end
  end

  // Queue entries. This gate runs from the root clock, so it also checks that
  // the parked link clock is running, like the rest of the queue.
  commit_t [LINK_QUEUE-1:0] queue_d;
  logic queue_en;
  logic queue_clk;

  always_comb begin
    queue_d = queue_q;
    if (commit_i && gate_en) begin
      queue_d[queue_tail_q] = commit_entry_i;
    end
  end

  assign queue_en = (commit_i && gate_en) || !rst_ni;

  lfa_clk_gate u_queue_gate (
      .clk_i    (clk_i),
      .en_i     (queue_en),
      .test_en_i(1'b0),
      .gclk_o   (queue_clk)
  );

  always_ff @(posedge queue_clk) begin
    queue_q <= queue_d;
  end

  assign queue_room_o = queue_count_q < QUEUE_CNT_W'(LINK_QUEUE);

  // Cell boundary choice. A data cell may start while its first row is being
  // written, because word 1 reads that row no earlier than the next cycle.
  assign space = frame_space;

  always_comb begin
    start = START_NONE;
    if (!cur_active_q) begin
      if (head_valid && head_kill) begin
        if (!head.data || filled_q >= ROW_CNT_W'(head.beats)) begin
          start = START_DRAIN;
        end
      end else if (link_up_i && space) begin
        if (ack_pending_q) begin
          start = START_ACK;
        end else if (state_q == LS_INIT && init_pending_q) begin
          start = START_INIT;
        end else if (state_q == LS_UP && park_send_q) begin
          start = START_PARK;
        end else if (credit_pending && !credit_sent_q) begin
          start = START_CREDIT;
        end else if (state_q == LS_UP && sync_pending_q) begin
          start = START_SYNC;
        end else if (head_valid && (!head.data || filled_q != '0 || wr_valid_i)) begin
          start = START_QUEUE;
        end else if (credit_pending) begin
          start = START_CREDIT;
        end
      end
    end
  end

  always_comb begin
    unique case (start)
      START_ACK: start_hdr = link_hdr(CT_LINK_INIT_ACK, {{(3 * LCNT_W) {1'b0}}, ack_echo_q});
      START_INIT: start_hdr = link_hdr(CT_LINK_INIT, {{(3 * LCNT_W) {1'b0}}, init_next_q});
      START_PARK: start_hdr = link_hdr(park_q == PS_PARK_WAIT ? CT_PARK : CT_UNPARK, '0);
      START_CREDIT: start_hdr = link_hdr(CT_LINK_CREDIT, rx_limit_i);
      START_SYNC: start_hdr = link_hdr(CT_LINK_SYNC, started_q);
      default: start_hdr = head.hdr;
    endcase
  end

  // Word sequencing
  assign cur_kill_now = cur_kill_q || !link_up_i;
  assign cur_payload = cur_data_q && cur_word_q != cur_last_q;
  assign payload_idx = cur_word_q - WORD_W'(1);
  assign row_offset = ROW_CNT_W'(payload_idx >> LANE_W);
  assign payload_ready = !cur_payload || filled_q > row_offset;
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
      if (!cur_data_q || filled_q >= ROW_CNT_W'(cur_beats_q)) begin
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
    req_row = head_row_q + ROW_W'(row_offset);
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

  // Cell in transmission and the backlog counters. Their gates run from the
  // root clock and also wait for the parked link clock.
  logic cur_en;
  logic cur_clk;
  logic rows_en;
  logic rows_clk;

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

  // Backlog and buffer rows
  logic [BACKLOG_W-1:0] backlog_d;
  logic [ROW_W-1:0] head_row_d;
  logic [ROW_W-1:0] tail_row_d;
  logic [ROW_CNT_W-1:0] rows_free_d;
  logic [ROW_CNT_W-1:0] filled_d;

  always_comb begin
    backlog_d = backlog_q + (commit_i ? BACKLOG_W'(commit_entry_i.words) : '0) -
        BACKLOG_W'(emit_counted) - drop_words;
    tail_row_d = tail_row_q;
    if (commit_i && commit_entry_i.data) begin
      tail_row_d = tail_row_q + ROW_W'(commit_entry_i.beats);
    end
    head_row_d = head_row_q + ROW_W'(release_rows);
    rows_free_d = rows_free_q + ROW_CNT_W'(release_rows) -
        ((commit_i && commit_entry_i.data) ? ROW_CNT_W'(commit_entry_i.beats) : '0);
    filled_d = filled_q + ROW_CNT_W'(wr_valid_i) - ROW_CNT_W'(release_rows);
  end

  assign rows_en = (gate_en && (commit_i || emit_counted || (drop_words != '0) ||
                                (release_rows != '0) || wr_valid_i)) || !rst_ni;

  lfa_clk_gate u_rows_gate (
      .clk_i    (clk_i),
      .en_i     (rows_en),
      .test_en_i(1'b0),
      .gclk_o   (rows_clk)
  );

  always_ff @(posedge rows_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q   <= '0;
      head_row_q  <= '0;
      tail_row_q  <= '0;
      rows_free_q <= ROW_CNT_W'(BUF_ROWS);
      filled_q    <= '0;
    end else begin
      backlog_q   <= backlog_d;
      head_row_q  <= head_row_d;
      tail_row_q  <= tail_row_d;
      rows_free_q <= rows_free_d;
      filled_q    <= filled_d;
    end
  end

  assign backlog_o   = backlog_q;
  assign rows_free_o = rows_free_q;
  assign tail_row_o  = tail_row_q;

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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_dropped_q <= 1'b0;
    end else begin
      limit_dropped_q <= 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (msg_credit && seq_lt(link_msg_i.count[cls], limit_q[cls])) begin
          limit_dropped_q <= 1'b1;
        end
      end
    end
  end

  // A stale LINK_INIT crossing our INIT_ACK makes the far end restart its limit
  // while our sent count stands. The balance then reads negative, which means
  // no credit, until the far end settles the difference from our LINK_SYNC.
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_credit_check
    `LFA_ASSERT(a_credit_not_overdrawn,
                !(commit_i && commit_entry_i.cls == class_t'(cls)) ||
                !balance[cls][LCNT_W-1] && balance[cls] >= LCNT_W'(commit_entry_i.cost) ||
                kill_now || limit_dropped_q,
                clk_i, rst_ni)
  end
  `LFA_ASSERT(a_queue_no_overflow, !commit_i || queue_count_q < QUEUE_CNT_W'(LINK_QUEUE), clk_i,
              rst_ni)
  `LFA_ASSERT(a_rows_reserved,
              !(commit_i && commit_entry_i.data) || rows_free_q >= ROW_CNT_W'(commit_entry_i.beats),
              clk_i, rst_ni)
  `LFA_ASSERT(a_rows_filled, filled_q + rows_free_q <= ROW_CNT_W'(BUF_ROWS), clk_i, rst_ni)
  `LFA_ASSERT(a_live_queue_up, !(head_valid && !kill_q[queue_head_q]) || state_q == LS_UP, clk_i,
              rst_ni)
  `LFA_ASSERT(a_backlog_bound, backlog_q < BACKLOG_W'(COMMIT_THRESHOLD + 2 * CELL_GRANULES + 2),
              clk_i, rst_ni)
  `LFA_ASSERT(
      a_gate_open_when_busy,
      gate_en || !(clear || commit_i || wr_valid_i || msg_credit || start != START_NONE || head_valid || tx_valid_o),
      clk_i, rst_ni)
  `LFA_ASSERT(
      a_credit_gate,
      gate_en && !credit_en |-> (sent_d == sent_q) && (limit_d == limit_q) && (started_d == started_q) && (adv_d == adv_q) && (alloc_d == alloc_q) && (alloc_valid_d == alloc_valid_q) && (room_next == room_q) && (any_credit_next == any_credit_q),
      clk_i, rst_ni)
  `LFA_ASSERT(
      a_rows_gate,
      (gate_en && !rows_en) |-> (backlog_d == backlog_q) && (head_row_d == head_row_q) && (tail_row_d == tail_row_q) && (rows_free_d == rows_free_q) && (filled_d == filled_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_queue_gate, !queue_en |-> queue_d == queue_q, clk_i, rst_ni)
  `LFA_ASSERT(a_parked_link_idle, !parked_o || (!head_valid && !usable_o), clk_i, rst_ni)
  `LFA_ASSERT(a_no_data_while_quiet,
              !(quiet && (start == START_QUEUE || start == START_CREDIT || start == START_SYNC)),
              clk_i, rst_ni)
  `LFA_ASSERT(a_park_only_when_drained,
              !(park_q == PS_DRAIN && park_d == PS_PARK_WAIT) || (!head_valid && !cur_active_q),
              clk_i, rst_ni)
  `LFA_COVER(c_kill_in_flight, cur_active_q && cur_data_q && !link_up_i, clk_i, rst_ni)
  `LFA_COVER(c_park_retry, park_retry, clk_i, rst_ni)
  `LFA_COVER(c_unpark_on_change_of_mind, park_q == PS_PARK_WAIT && !park_req_i && msg_park_ack,
             clk_i, rst_ni)
  `LFA_COVER(c_clear_with_queue, clear && head_valid, clk_i, rst_ni)

endmodule
