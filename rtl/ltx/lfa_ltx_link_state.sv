// Link state and link credit of one fabric link.
//
// We run the INIT/UP handshake with the fill ahead of it, keep the per-class
// counts of granules sent and the limits the switch element returned, and
// decide which link-local cell is due at the next cell boundary. The sequencer
// in lfa_ltx_link makes the final choice between that cell and the head of the
// transmit queue.

`include "lfa_assert.svh"

module lfa_ltx_link_state
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    link_up_i,
    // lrx
    input  logic                                    link_msg_valid_i,
    input  link_msg_t                               link_msg_i,
    input  logic      [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_i,
    output logic                                    link_clear_o,
    output logic                                    link_ready_o,
    // shared timers
    input  logic                                    sync_tick_i,
    input  logic                                    init_tick_i,
    // fill words
    input  logic                                    fill_sent_i,
    output logic                                    fill_pending_o,
    // park handshake
    input  logic                                    quiet_i,
    input  logic                                    park_send_i,
    input  logic                                    park_wait_i,
    input  logic                                    unpark_done_i,
    input  logic                                    gate_en_i,
    output logic                                    msg_park_ack_o,
    output logic                                    msg_unpark_ack_o,
    // state for the sequencer and the dispatcher
    output logic                                    link_is_up_o,
    output logic                                    clear_o,
    output logic                                    settled_o,
    output logic                                    msg_credit_o,
    output logic      [NUM_CLASSES-1:0][ROOM_W-1:0] room_o,
    output logic      [NUM_CLASSES-1:0]             any_credit_o,
    output logic                                    credit_home_o,
    // cell boundary
    input  logic                                    commit_i,
    input  class_t                                  commit_cls_i,
    input  logic      [     COST_W-1:0]             commit_cost_i,
    // credit of killed cells, also taken off the started count for a pending cell
    input  logic      [            2:0]             refund_i,
    input  class_t    [            2:0]             refund_cls_i,
    input  logic      [            2:0][COST_W-1:0] refund_cost_i,
    input  logic      [            2:0]             refund_started_i,
    input  start_e                                  start_i,
    input  class_t                                  head_cls_i,
    input  logic      [     COST_W-1:0]             head_cost_i,
    output start_e                                  local_start_o,
    output logic                                    credit_pending_o,
    output logic      [      HDR_W-1:0]             local_hdr_o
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
  logic [FILL_W-1:0] fill_left_q;
  logic msg_init;
  logic msg_ack;
  logic msg_credit;
  logic clear;
  logic kill_now;
  logic credit_pending;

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
  assign msg_park_ack_o = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_PARK_ACK &&
      state_q == LS_UP;
  assign msg_unpark_ack_o = link_msg_valid_i && link_up_i && link_msg_i.ctype == CT_UNPARK_ACK &&
      state_q == LS_UP;
  assign clear = msg_init || msg_ack;
  assign kill_now = clear || !link_up_i;

  // lrx returns credit for every cell it forwards, so rx_limit can move at
  // every cell boundary. A LINK_CREDIT therefore never takes two boundaries
  // in a row while other cells wait, to avoid starving data and LINK_SYNC.
  //
  // lrx shows the cleared limit a cycle or two after link_clear, so we hold
  // LINK_CREDIT back for two cycles to avoid advertising the old limit.
  assign credit_pending = state_q == LS_UP && !clear && clear_hold_q == '0 && !quiet_i &&
      (credit_force_q || adv_q != rx_limit_i);

  // LINK_INIT numbers, clocked only when one is sent or received
  logic init_clk;

  lfa_clk_gate u_init_gate (
      .clk_i    (clk_i),
      .en_i     (msg_init || (start_i == START_INIT) || !rst_ni),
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
      if (start_i == START_INIT) begin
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
      fill_left_q    <= FILL_W'(FILL_WORDS);
    end else begin
      clear_hold_q <= {clear_hold_q[0], clear};
      if (start_i != START_NONE && start_i != START_DRAIN) begin
        credit_sent_q <= start_i == START_CREDIT;
      end
      link_clear_q <= clear;

      if (!link_up_i) begin
        state_q <= LS_INIT;
      end else if (msg_ack) begin
        state_q <= LS_UP;
      end

      // The far end may still be inside a cell that we cut at reset or at
      // link-down. The fill ends that cell and fails every header check, so
      // the far end hunts and frames our first LINK_INIT.
      if (!link_up_i) begin
        if (fill_left_q != FILL_W'(FILL_WORDS)) begin
          fill_left_q <= FILL_W'(FILL_WORDS);
        end
      end else if (fill_sent_i) begin
        fill_left_q <= fill_left_q - FILL_W'(1);
      end

      if (!link_up_i) begin
        init_pending_q <= 1'b1;
      end else if (start_i == START_INIT) begin
        init_pending_q <= 1'b0;
      end else if (state_q == LS_INIT && init_tick_i) begin
        init_pending_q <= 1'b1;
      end

      if (!link_up_i) begin
        ack_pending_q <= 1'b0;
      end else if (msg_init) begin
        ack_pending_q <= 1'b1;
      end else if (start_i == START_ACK) begin
        ack_pending_q <= 1'b0;
      end

      if (start_i == START_INIT) begin
        init_sent_q <= 1'b1;
      end

      if (!link_up_i) begin
        credit_force_q <= 1'b0;
      end else if (msg_ack || (msg_init && state_q == LS_UP) ||
                   (sync_tick_i && state_q == LS_UP) || unpark_done_i) begin
        credit_force_q <= 1'b1;
      end else if (start_i == START_CREDIT) begin
        credit_force_q <= 1'b0;
      end

      // No LINK_SYNC from PARK to UNPARK_ACK. PARK goes ahead of a pending one.
      if (!link_up_i || state_q != LS_UP) begin
        sync_pending_q <= 1'b0;
      end else if (quiet_i) begin
        sync_pending_q <= 1'b0;
      end else if (sync_tick_i) begin
        sync_pending_q <= 1'b1;
      end else if (start_i == START_SYNC) begin
        sync_pending_q <= 1'b0;
      end
    end
  end

  assign fill_pending_o = fill_left_q != '0;
  assign link_clear_o = link_clear_q;
  assign link_ready_o = state_q == LS_UP && link_up_i;
  assign link_is_up_o = state_q == LS_UP;
  assign clear_o = clear;
  assign settled_o = state_q == LS_UP && link_up_i && !clear && clear_hold_q == '0;
  assign msg_credit_o = msg_credit;

  // Link-local cell due at the next boundary. A LINK_CREDIT that went at the
  // last boundary waits behind the transmit queue.
  always_comb begin
    local_start_o = START_NONE;
    if (ack_pending_q) begin
      local_start_o = START_ACK;
    end else if (state_q == LS_INIT && init_pending_q) begin
      local_start_o = START_INIT;
    end else if (state_q == LS_UP && park_send_i) begin
      local_start_o = START_PARK;
    end else if (credit_pending && !credit_sent_q) begin
      local_start_o = START_CREDIT;
    end else if (state_q == LS_UP && sync_pending_q) begin
      local_start_o = START_SYNC;
    end
  end

  assign credit_pending_o = credit_pending;

  always_comb begin
    unique case (start_i)
      START_ACK: local_hdr_o = link_hdr(CT_LINK_INIT_ACK, {{(3 * LCNT_W) {1'b0}}, ack_echo_q});
      START_INIT: local_hdr_o = link_hdr(CT_LINK_INIT, {{(3 * LCNT_W) {1'b0}}, init_next_q});
      START_PARK: local_hdr_o = link_hdr(park_wait_i ? CT_PARK : CT_UNPARK, '0);
      START_CREDIT: local_hdr_o = link_hdr(CT_LINK_CREDIT, rx_limit_i);
      START_SYNC: local_hdr_o = link_hdr(CT_LINK_SYNC, started_q);
      default: local_hdr_o = '0;
    endcase
  end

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

  // Every class has its whole allocation back
  always_comb begin
    credit_home_o = alloc_valid_q;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (balance[cls] != alloc_q[cls]) begin
        credit_home_o = 1'b0;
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
        if (commit_i && commit_cls_i == class_t'(cls)) begin
          sent_d[cls] = sent_q[cls] + LCNT_W'(commit_cost_i);
        end
        if (start_i == START_QUEUE && head_cls_i == class_t'(cls)) begin
          started_d[cls] = started_q[cls] + LCNT_W'(head_cost_i);
        end
        for (int source = 0; source < 3; source++) begin
          if (refund_i[source] && refund_cls_i[source] == class_t'(cls)) begin
            sent_d[cls] = sent_d[cls] - LCNT_W'(refund_cost_i[source]);
            if (refund_started_i[source]) begin
              started_d[cls] = started_d[cls] - LCNT_W'(refund_cost_i[source]);
            end
          end
        end
        if (msg_credit) begin
          limit_d[cls] = link_msg_i.count[cls];
        end
      end
      if (start_i == START_CREDIT) begin
        adv_d = rx_limit_i;
      end
    end
  end

  // The root clock feeds this gate, so it also waits for the parked link clock
  assign credit_en = (gate_en_i && (clear || msg_credit || commit_i || refund_i != '0 ||
                                    start_i == START_QUEUE ||
                                    start_i == START_CREDIT || room_next != room_q ||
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
                !(commit_i && commit_cls_i == class_t'(cls)) ||
                !balance[cls][LCNT_W-1] && balance[cls] >= LCNT_W'(commit_cost_i) ||
                kill_now || limit_dropped_q,
                clk_i, rst_ni)
  end
  // A killed cell gives back no more than it took
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_alloc_check
    `LFA_ASSERT(
        a_credit_within_alloc,
        !alloc_valid_q || balance[cls][LCNT_W-1] || balance[cls] <= alloc_q[cls] || limit_dropped_q,
        clk_i, rst_ni)
  end
  `LFA_ASSERT(a_fill_before_cells,
              fill_left_q == '0 || start_i == START_NONE || start_i == START_DRAIN, clk_i, rst_ni)
  `LFA_ASSERT(a_fill_counted, !fill_sent_i || fill_left_q != '0, clk_i, rst_ni)
  `LFA_ASSERT(
      a_credit_gate,
      gate_en_i && !credit_en |-> (sent_d == sent_q) && (limit_d == limit_q) && (started_d == started_q) && (adv_d == adv_q) && (alloc_d == alloc_q) && (alloc_valid_d == alloc_valid_q) && (room_next == room_q) && (any_credit_next == any_credit_q),
      clk_i, rst_ni)

endmodule
