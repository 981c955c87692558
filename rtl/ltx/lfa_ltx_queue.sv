// One transmit queue of a fabric link, class 3 or classes 0 to 2: the cells
// that the dispatcher committed and the link has not started, their words,
// and the region of transmit buffer rows that the read streams fill in
// commit order. An entry is killed at link-down or a clear, and also once
// the block is disabled or its peer cleared, which we look up per entry one
// cycle late to keep the peer mask off the start decision.

`include "lfa_assert.svh"

module lfa_ltx_queue
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
#(
    parameter  int unsigned DEPTH = LINK_QUEUE,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                     clk_i,
    input  logic                     gclk_i,
    input  logic                     gate_en_i,
    input  logic                     rst_ni,
    input  logic                     link_up_i,
    input  logic                     clear_i,
    input  logic                     enable_i,
    input  logic    [ NUM_NODES-1:0] peer_mask_i,
    // commit from the dispatcher
    input  logic                     commit_i,
    input  commit_t                  commit_entry_i,
    input  logic                     commit_off_i,
    output logic                     queue_room_o,
    output logic    [ BACKLOG_W-1:0] words_o,
    output logic    [ ROW_CNT_W-1:0] rows_free_o,
    output logic    [  REGION_W-1:0] tail_row_o,
    // head for the sequencer
    output commit_t                  head_o,
    output logic                     head_valid_o,
    output logic                     head_kill_o,
    output logic                     head_live_o,
    output logic                     head_off_o,
    output logic                     head_drop_o,
    output logic                     head_refund_o,
    input  logic                     pop_i,
    input  logic    [BEAT_CNT_W-1:0] release_rows_i,
    output logic    [  REGION_W-1:0] head_row_o,
    output logic    [ ROW_CNT_W-1:0] filled_o,
    // transmit buffer write from the read streams
    input  logic                     wr_valid_i
);

  commit_t [DEPTH-1:0] queue_q;
  logic [DEPTH-1:0] kill_q;
  logic [PTR_W-1:0] queue_head_q;
  logic [PTR_W-1:0] queue_tail_q;
  logic [CNT_W-1:0] queue_count_q;
  commit_t head;
  logic head_valid;
  logic head_kill;
  logic kill_now;
  logic [DEPTH-1:0] off_now;
  logic [DEPTH-1:0] drop_q;
  logic [DEPTH-1:0] refund_q;

  logic [BACKLOG_W-1:0] words_q;
  logic [REGION_W-1:0] head_row_q;
  logic [REGION_W-1:0] tail_row_q;
  logic [ROW_CNT_W-1:0] rows_free_q;
  logic [ROW_CNT_W-1:0] filled_q;

  function automatic logic [PTR_W-1:0] bump(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign kill_now = clear_i || !link_up_i;

  // Peer lookup per entry
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      off_now[entry] = !enable_i || !peer_mask_i[hdr_peer(queue_q[entry].hdr)];
    end
  end

  // Commit queue
  assign head = queue_q[queue_head_q];
  assign head_valid = queue_count_q != '0;
  assign head_kill = kill_q[queue_head_q] || kill_now;

  always_ff @(posedge gclk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q        <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (kill_now) begin
        kill_q <= '1;
      end else begin
        kill_q <= kill_q | off_now;
      end
      if (commit_i) begin
        kill_q[queue_tail_q] <= kill_now || commit_off_i;
        queue_tail_q <= bump(queue_tail_q);
      end
      if (pop_i) begin
        queue_head_q <= bump(queue_head_q);
      end
      queue_count_q <= queue_count_q + CNT_W'(commit_i) - CNT_W'(pop_i);
    end
  end

  // Entries killed by the disable or a peer clear. They count as dropped and
  // give back their link credit when drained, unless a clear has already
  // zeroed the credit counters.
  logic [DEPTH-1:0] drop_d;
  logic [DEPTH-1:0] refund_d;
  logic [DEPTH-1:0] off_kill;
  logic [DEPTH-1:0] held;
  logic drop_en;
  logic drop_clk;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (PTR_W'(entry) >= queue_head_q) begin
        held[entry] = CNT_W'(PTR_W'(entry) - queue_head_q) < queue_count_q;
      end else begin
        held[entry] = CNT_W'(entry + DEPTH) - CNT_W'(queue_head_q) < queue_count_q;
      end
    end
    off_kill = off_now & ~kill_q & held;
    drop_d   = drop_q;
    refund_d = refund_q;
    if (!kill_now) begin
      drop_d   = drop_q | off_kill;
      refund_d = refund_q | off_kill;
    end else begin
      refund_d = refund_q & ~held;
    end
    if (commit_i) begin
      drop_d[queue_tail_q]   = !kill_now && commit_off_i;
      refund_d[queue_tail_q] = !kill_now && commit_off_i;
    end
  end

  assign drop_en = (gate_en_i && (head_valid || commit_i)) || !rst_ni;

  lfa_clk_gate u_drop_gate (
      .clk_i    (clk_i),
      .en_i     (drop_en),
      .test_en_i(1'b0),
      .gclk_o   (drop_clk)
  );

  always_ff @(posedge drop_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q   <= '0;
      refund_q <= '0;
    end else begin
      drop_q   <= drop_d;
      refund_q <= refund_d;
    end
  end

  // Queue entries. This gate runs from the root clock, so it also checks that
  // the parked link clock is running, like the rest of the queue.
  commit_t [DEPTH-1:0] queue_d;
  logic queue_en;
  logic queue_clk;

  always_comb begin
    queue_d = queue_q;
    if (commit_i && gate_en_i) begin
      queue_d[queue_tail_q] = commit_entry_i;
    end
  end

  assign queue_en = (commit_i && gate_en_i) || !rst_ni;

  lfa_clk_gate u_queue_gate (
      .clk_i    (clk_i),
      .en_i     (queue_en),
      .test_en_i(1'b0),
      .gclk_o   (queue_clk)
  );

  always_ff @(posedge queue_clk) begin
    queue_q <= queue_d;
  end

  assign queue_room_o = queue_count_q < CNT_W'(DEPTH);
  assign head_o = head;
  assign head_valid_o = head_valid;
  assign head_kill_o = head_kill;
  assign head_live_o = head_valid && !kill_q[queue_head_q];
  assign head_off_o = off_now[queue_head_q];
  assign head_drop_o = drop_q[queue_head_q];
  assign head_refund_o = refund_q[queue_head_q];

  // Queued words and buffer rows. The gate runs from the root clock and also
  // waits for the parked link clock.
  logic [BACKLOG_W-1:0] words_d;
  logic [REGION_W-1:0] head_row_d;
  logic [REGION_W-1:0] tail_row_d;
  logic [ROW_CNT_W-1:0] rows_free_d;
  logic [ROW_CNT_W-1:0] filled_d;
  logic rows_en;
  logic rows_clk;

  always_comb begin
    words_d = words_q + (commit_i ? BACKLOG_W'(commit_entry_i.words) : '0) -
        (pop_i ? BACKLOG_W'(head.words) : '0);
    tail_row_d = tail_row_q;
    if (commit_i && commit_entry_i.data) begin
      tail_row_d = tail_row_q + REGION_W'(commit_entry_i.beats);
    end
    head_row_d = head_row_q + REGION_W'(release_rows_i);
    rows_free_d = rows_free_q + ROW_CNT_W'(release_rows_i) -
        ((commit_i && commit_entry_i.data) ? ROW_CNT_W'(commit_entry_i.beats) : '0);
    filled_d = filled_q + ROW_CNT_W'(wr_valid_i) - ROW_CNT_W'(release_rows_i);
  end

  assign rows_en = (gate_en_i && (commit_i || pop_i || (release_rows_i != '0) || wr_valid_i)) ||
      !rst_ni;

  lfa_clk_gate u_rows_gate (
      .clk_i    (clk_i),
      .en_i     (rows_en),
      .test_en_i(1'b0),
      .gclk_o   (rows_clk)
  );

  always_ff @(posedge rows_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q     <= '0;
      head_row_q  <= '0;
      tail_row_q  <= '0;
      rows_free_q <= ROW_CNT_W'(REGION_ROWS);
      filled_q    <= '0;
    end else begin
      words_q     <= words_d;
      head_row_q  <= head_row_d;
      tail_row_q  <= tail_row_d;
      rows_free_q <= rows_free_d;
      filled_q    <= filled_d;
    end
  end

  assign words_o     = words_q;
  assign rows_free_o = rows_free_q;
  assign tail_row_o  = tail_row_q;
  assign head_row_o  = head_row_q;
  assign filled_o    = filled_q;

  // Assertions
  `LFA_ASSERT(a_queue_no_overflow, !commit_i || queue_count_q < CNT_W'(DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(a_rows_reserved,
              !(commit_i && commit_entry_i.data) || rows_free_q >= ROW_CNT_W'(commit_entry_i.beats),
              clk_i, rst_ni)
  `LFA_ASSERT(a_rows_filled, filled_q + rows_free_q <= ROW_CNT_W'(REGION_ROWS), clk_i, rst_ni)
  `LFA_ASSERT(a_words_bound, words_q < BACKLOG_W'(COMMIT_THRESHOLD + 2 * CELL_GRANULES + 2), clk_i,
              rst_ni)
  `LFA_ASSERT(a_words_empty, (queue_count_q == '0) == (words_q == '0), clk_i, rst_ni)
  `LFA_ASSERT(
      a_rows_gate,
      (gate_en_i && !rows_en) |-> (words_d == words_q) && (head_row_d == head_row_q) && (tail_row_d == tail_row_q) && (rows_free_d == rows_free_q) && (filled_d == filled_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_queue_gate, !queue_en |-> queue_d == queue_q, clk_i, rst_ni)
  `LFA_COVER(c_clear_with_queue, clear_i && head_valid, clk_i, rst_ni)
  `LFA_ASSERT(a_drop_killed, (drop_q & ~kill_q) == '0, clk_i, rst_ni)
  `LFA_ASSERT(a_drop_gate, (gate_en_i && !drop_en) |-> (drop_d == drop_q) && (refund_d == refund_q),
              clk_i, rst_ni)

endmodule
