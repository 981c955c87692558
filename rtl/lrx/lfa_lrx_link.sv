// One receive link: framing, receive buffer, descriptor queue and credit
//
// Checked cells are written to a 2 KB ring of host-beat rows and described in
// two descriptor queues in arrival order, one for class 3 data cells and one
// for the rest. We count granules per class as they are committed, buffered,
// returned and settled by LINK_SYNC, and publish the cumulative limit
// (allocation plus granules returned) for LINK_CREDIT. While the link is idle,
// parked or not, all of this stops on a gated clock.

`include "lfa_assert.svh"

module lfa_lrx_link
  import lfa_pkg::*;
  import lfa_lrx_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     enable_i,
    input  node_t                                    node_id_i,
    input  logic       [NUM_CLASSES-1:0][       7:0] alloc_i,
    input  logic                                     link_up_i,
    input  logic                                     rx_valid_i,
    output logic                                     rx_ready_o,
    input  logic       [     LINK_W-1:0]             rx_data_i,
    input  logic                                     link_clear_i,
    input  logic                                     link_ready_i,
    output logic                                     head_valid_o,
    output lrx_desc_t                                head_o,
    input  logic                                     pop_i,
    input  logic                                     release_i,
    output logic                                     c3_valid_o,
    output data_desc_t                               c3_head_o,
    input  logic                                     c3_pop_i,
    input  logic                                     c3_release_i,
    input  logic                                     rd_en_i,
    input  ring_row_t                                rd_addr_i,
    output logic       [     HOST_W-1:0]             rd_data_o,
    output logic                                     msg_valid_o,
    output link_msg_t                                msg_o,
    output logic       [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_o,
    output logic                                     hdr_fail_o,
    output logic                                     hunt_word_o,
    output logic                                     crc_fail_o,
    output logic                                     overrun_o,
    output logic                                     link_init_o
);

  localparam class_t CTRL_CLASS = class_t'(NUM_CLASSES - 1);
  // Granules returned in one cycle: a cell sent back at once, a released
  // lower cell, a released class 3 cell, its held holes and a control cell
  localparam int unsigned RET_ADD_W = 8;
  localparam int unsigned HOLE_W = 8;

  logic [NUM_CLASSES-1:0][8:0] occ_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] received_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] returned_q;
  logic [NUM_CLASSES-1:0][RET_ADD_W-1:0] return_add_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] shortfall_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_q;

  logic [DESC_CNT_W-1:0] main_cells_q;
  ring_ptr_t main_start_q;
  logic [C3_CNT_W-1:0] c3_cells_q;
  ring_ptr_t c3_start_q;
  logic inflight_q;
  logic inflight_stale_q;
  class_t inflight_class_q;
  logic [COST_W-1:0] inflight_cost_q;
  ring_ptr_t inflight_end_q;
  logic c3_inflight_q;
  logic c3_stale_q;
  logic [COST_W-1:0] c3_cost_q;
  ring_ptr_t c3_end_q;
  logic [HOLE_W-1:0] hole_cost_q;
  ring_ptr_t hole_end_q;

  ring_ptr_t commit_ptr;
  ring_ptr_t ring_used;
  ring_ptr_t ring_free;
  ring_ptr_t main_age;
  ring_ptr_t c3_age;
  logic [DESC_CNT_W-1:0] desc_count;
  logic [C3_CNT_W-1:0] c3_count;
  logic desc_free;

  logic ram_we;
  ring_row_t ram_waddr;
  logic [HOST_W-1:0] ram_wdata;
  logic push;
  lrx_desc_t push_desc;
  data_desc_t push_data;
  logic push_c3;
  logic push_main;
  logic account;
  class_t account_class;
  logic [COST_W-1:0] account_cost;
  logic account_buffered;
  logic sync;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] sync_count;

  // Link clock. It opens in the cycle a word arrives and stays open while the
  // frame pipeline holds it or a cell or count is pending, so an idle link,
  // parked or not, stops between control cells. A parked link still answers
  // a LINK_INIT from a far end that reset.
  localparam int unsigned WAKE_CYCLES = 4;

  logic [NUM_CLASSES-1:0] limit_moves;
  logic busy;
  logic [2:0] wake_q;
  logic gate_en;
  logic gclk;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      limit_moves[cls] = (LCNT_W'(alloc_i[cls]) + returned_q[cls]) != rx_limit_q[cls];
    end
  end

  assign busy = head_valid_o || inflight_q || c3_valid_o || c3_inflight_q || (hole_cost_q != '0) ||
      (return_add_q != '0) || (shortfall_q != '0) || (limit_moves != '0);
  assign gate_en = !link_up_i || !rx_ready_o || rx_valid_i || link_clear_i || (wake_q != '0) ||
      busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else if (rx_valid_i || !link_up_i) begin
      wake_q <= 3'(WAKE_CYCLES);
    end else if (wake_q != '0) begin
      wake_q <= wake_q - 3'd1;
    end
  end

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .gclk_o   (gclk)
  );

  // Rows in use run from the older of the two queues' first unfinished cells
  assign main_age = (main_cells_q != '0) ? commit_ptr - main_start_q : '0;
  assign c3_age = (c3_cells_q != '0) ? commit_ptr - c3_start_q : '0;
  assign ring_used = (c3_age > main_age) ? c3_age : main_age;
  assign ring_free = ring_ptr_t'(RING_ROWS) - ring_used;
  assign desc_free = (desc_count < DESC_CNT_W'(DESC_DEPTH)) &&
      (c3_count < C3_CNT_W'(C3_DESC_DEPTH));

  lfa_lrx_frame u_frame (
      .clk_i             (gclk),
      .free_clk_i        (clk_i),
      .clk_en_i          (gate_en),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .node_id_i         (node_id_i),
      .alloc_i           (alloc_i),
      .link_up_i         (link_up_i),
      .rx_valid_i        (rx_valid_i),
      .rx_ready_o        (rx_ready_o),
      .rx_data_i         (rx_data_i),
      .link_clear_i      (link_clear_i),
      .link_ready_i      (link_ready_i),
      .occupancy_i       (occ_q),
      .ring_free_i       (ring_free),
      .desc_free_i       (desc_free),
      .ram_we_o          (ram_we),
      .ram_waddr_o       (ram_waddr),
      .ram_wdata_o       (ram_wdata),
      .commit_ptr_o      (commit_ptr),
      .push_o            (push),
      .push_desc_o       (push_desc),
      .account_o         (account),
      .account_class_o   (account_class),
      .account_cost_o    (account_cost),
      .account_buffered_o(account_buffered),
      .msg_valid_o       (msg_valid_o),
      .msg_o             (msg_o),
      .sync_o            (sync),
      .sync_count_o      (sync_count),
      .hdr_fail_o        (hdr_fail_o),
      .hunt_word_o       (hunt_word_o),
      .crc_fail_o        (crc_fail_o),
      .overrun_o         (overrun_o),
      .link_init_o       (link_init_o)
  );

  lfa_ram_1r1w #(
      .DEPTH(RING_ROWS),
      .WIDTH(HOST_W)
  ) u_ring (
      .clk_i  (gclk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (rd_en_i),
      .raddr_i(rd_addr_i),
      .rdata_o(rd_data_o)
  );

  // Class 3 data cells to their own queue
  assign push_data = data_desc_t'(push_desc.body[DATA_DESC_W-1:0]);
  assign push_c3   = push && (push_desc.kind == DK_DATA) && (push_data.hdr.cls == 2'd3);
  assign push_main = push && !push_c3;

  lfa_lrx_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk_i      (gclk),
      .rst_ni     (rst_ni),
      .flush_i    (link_clear_i),
      .push_i     (push_main),
      .push_data_i(push_desc),
      .pop_i      (pop_i),
      .valid_o    (head_valid_o),
      .data_o     (head_o),
      .count_o    (desc_count)
  );

  lfa_lrx_fifo #(
      .DEPTH(C3_DESC_DEPTH),
      .WIDTH(DATA_DESC_W)
  ) u_c3_desc (
      .clk_i      (gclk),
      .rst_ni     (rst_ni),
      .flush_i    (link_clear_i),
      .push_i     (push_c3),
      .push_data_i(push_data),
      .pop_i      (c3_pop_i),
      .valid_o    (c3_valid_o),
      .data_o     (c3_head_o),
      .count_o    (c3_count)
  );

  // Cell leaving towards rob or a control consumer
  data_desc_t head_data;
  logic data_pop;
  logic ctrl_pop;
  logic release_counts;
  logic c3_ahead;
  logic c3_release_counts;
  logic c3_hole;
  logic holes_free;
  ring_ptr_t hole_age;

  assign head_data = data_desc_t'(head_o.body[DATA_DESC_W-1:0]);
  assign data_pop = pop_i && (head_o.kind == DK_DATA);
  assign ctrl_pop = pop_i && (head_o.kind != DK_DATA);
  assign release_counts = release_i && !inflight_stale_q;

  // A class 3 cell read ahead of an older main cell leaves a hole in the
  // ring. We hold its credit until the main queue has passed the hole, so the
  // far end never fills more rows than the allocations cover.
  assign hole_age = commit_ptr - hole_end_q;
  assign c3_ahead = (main_cells_q != '0) && (main_age > c3_age);
  assign c3_release_counts = c3_release_i && !c3_stale_q && !c3_ahead;
  assign c3_hole = c3_release_i && !c3_stale_q && c3_ahead;
  assign holes_free = (hole_cost_q != '0) && ((main_cells_q == '0) || (main_age <= hole_age));

  // A clear leaves a cell already handed to the reader in the ring. It stays
  // counted in its queue until it is released, so its rows and the flushed
  // rows behind it stay in use and new cells never overwrite it.
  logic inflight_after;
  logic c3_inflight_after;
  logic main_data_push;
  logic [DESC_CNT_W-1:0] main_cells_d;
  logic [C3_CNT_W-1:0] c3_cells_d;

  assign inflight_after = (inflight_q && !release_i) || data_pop;
  assign c3_inflight_after = (c3_inflight_q && !c3_release_i) || c3_pop_i;
  assign main_data_push = push_main && (push_desc.kind == DK_DATA);

  always_comb begin
    main_cells_d = main_cells_q + DESC_CNT_W'(main_data_push) - DESC_CNT_W'(release_i);
    c3_cells_d   = c3_cells_q + C3_CNT_W'(push_c3) - C3_CNT_W'(c3_release_i);
    if (link_clear_i) begin
      main_cells_d = DESC_CNT_W'(inflight_after);
      c3_cells_d   = C3_CNT_W'(c3_inflight_after);
    end
  end

  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      main_cells_q <= '0;
      main_start_q <= '0;
      c3_cells_q <= '0;
      c3_start_q <= '0;
      inflight_q <= 1'b0;
      inflight_stale_q <= 1'b0;
      inflight_class_q <= '0;
      inflight_cost_q <= '0;
      inflight_end_q <= '0;
      c3_inflight_q <= 1'b0;
      c3_stale_q <= 1'b0;
      c3_cost_q <= '0;
      c3_end_q <= '0;
      hole_cost_q <= '0;
      hole_end_q <= '0;
    end else begin
      if (main_cells_q != main_cells_d) begin
        main_cells_q <= main_cells_d;
      end
      if (c3_cells_q != c3_cells_d) begin
        c3_cells_q <= c3_cells_d;
      end

      // First unfinished cell of each queue, or a point before it
      if (data_pop) begin
        main_start_q <= head_data.start;
      end else if (release_i) begin
        main_start_q <= inflight_end_q;
      end else if (main_data_push && main_cells_q == '0) begin
        main_start_q <= push_data.start;
      end
      if (c3_pop_i) begin
        c3_start_q <= c3_head_o.start;
      end else if (c3_release_i) begin
        c3_start_q <= c3_end_q;
      end else if (push_c3 && c3_cells_q == '0) begin
        c3_start_q <= push_data.start;
      end

      // Holes left by class 3 cells, all freed once the main queue passes the last
      if (link_clear_i) begin
        hole_cost_q <= '0;
      end else if (holes_free || c3_hole) begin
        hole_cost_q <= (holes_free ? '0 : hole_cost_q) + (c3_hole ? HOLE_W'(c3_cost_q) : '0);
      end
      if (c3_hole) begin
        hole_end_q <= c3_end_q;
      end

      if (inflight_q != inflight_after) begin
        inflight_q <= inflight_after;
      end
      if (release_i) begin
        inflight_stale_q <= 1'b0;
      end
      if (data_pop) begin
        inflight_class_q <= head_data.hdr.cls;
        inflight_cost_q  <= data_cost(head_data.hdr.len_m1[7:4]);
        inflight_end_q   <= head_data.start + data_rows(head_data.hdr.len_m1);
      end

      if (c3_inflight_q != c3_inflight_after) begin
        c3_inflight_q <= c3_inflight_after;
      end
      if (c3_release_i) begin
        c3_stale_q <= 1'b0;
      end
      if (c3_pop_i) begin
        c3_cost_q <= data_cost(c3_head_o.hdr.len_m1[7:4]);
        c3_end_q  <= c3_head_o.start + data_rows(c3_head_o.hdr.len_m1);
      end

      if (link_clear_i) begin
        inflight_stale_q <= inflight_after;
        c3_stale_q <= c3_inflight_after;
      end
    end
  end

  // Granule accounting per class
  logic [NUM_CLASSES-1:0][8:0] occ_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] received_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] returned_d;
  logic [NUM_CLASSES-1:0][RET_ADD_W-1:0] return_add_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] shortfall_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_d;
  logic count_en;
  logic count_clk;

  always_comb begin
    logic [8:0] occ_add;
    logic [8:0] occ_sub;
    logic [RET_ADD_W-1:0] ret_add;
    logic [LCNT_W-1:0] rcv_add;
    logic [LCNT_W-1:0] diff;

    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      occ_add = '0;
      occ_sub = '0;
      ret_add = '0;
      rcv_add = shortfall_q[cls];
      if (account && account_class == class_t'(cls)) begin
        rcv_add = LCNT_W'(account_cost);
        if (account_buffered) begin
          occ_add = 9'(account_cost);
        end else begin
          ret_add = RET_ADD_W'(account_cost);
        end
      end
      if (release_counts && inflight_class_q == class_t'(cls)) begin
        occ_sub = 9'(inflight_cost_q);
        ret_add = ret_add + RET_ADD_W'(inflight_cost_q);
      end
      if (c3_release_counts && cls == 3) begin
        occ_sub = occ_sub + 9'(c3_cost_q);
        ret_add = ret_add + RET_ADD_W'(c3_cost_q);
      end
      if (holes_free && cls == 3) begin
        occ_sub = occ_sub + 9'(hole_cost_q);
        ret_add = ret_add + RET_ADD_W'(hole_cost_q);
      end
      if (ctrl_pop && cls == int'(CTRL_CLASS)) begin
        occ_sub = occ_sub + 9'd1;
        ret_add = ret_add + RET_ADD_W'(1);
      end

      occ_d[cls] = occ_q[cls] + occ_add - occ_sub;
      received_d[cls] = received_q[cls] + rcv_add;
      return_add_d[cls] = ret_add;
      returned_d[cls] = returned_q[cls] + LCNT_W'(return_add_q[cls]) + shortfall_q[cls];

      // LINK_SYNC: credit what the sender sent beyond what we accounted
      diff = sync_count[cls] - received_q[cls];
      shortfall_d[cls] = (sync && !diff[LCNT_W-1]) ? diff : '0;

      rx_limit_d[cls] = LCNT_W'(alloc_i[cls]) + returned_q[cls];
    end

    if (link_clear_i) begin
      occ_d = '0;
      received_d = '0;
      returned_d = '0;
      return_add_d = '0;
      shortfall_d = '0;
    end
  end

  // The counters and the limit share one gate from the root clock, which also
  // waits for the parked link clock. At idle it opens only for control cells.
  assign count_en = (gate_en && (link_clear_i || account || release_counts || c3_release_counts ||
                                 holes_free || ctrl_pop || sync ||
                                 (return_add_q != '0) || (shortfall_q != '0) ||
                                 (limit_moves != '0))) || !rst_ni;

  lfa_clk_gate u_count_gate (
      .clk_i    (clk_i),
      .en_i     (count_en),
      .test_en_i(1'b0),
      .gclk_o   (count_clk)
  );

  always_ff @(posedge count_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
      received_q <= '0;
      returned_q <= '0;
      return_add_q <= '0;
      shortfall_q <= '0;
      rx_limit_q <= '0;
    end else begin
      occ_q <= occ_d;
      received_q <= received_d;
      returned_q <= returned_d;
      return_add_q <= return_add_d;
      shortfall_q <= shortfall_d;
      rx_limit_q <= rx_limit_d;
    end
  end

  assign rx_limit_o = rx_limit_q;

  `LFA_ASSERT(
      a_count_gate,
      gate_en && !count_en |-> (occ_d == occ_q) && (received_d == received_q) && (returned_d == returned_q) && (return_add_d == return_add_q) && (shortfall_d == shortfall_q) && (rx_limit_d == rx_limit_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_gate_open_on_word,
              gate_en || !(rx_valid_i || link_clear_i || pop_i || c3_pop_i || rd_en_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_ring_not_overfilled, ring_used <= ring_ptr_t'(RING_ROWS), clk_i, rst_ni)
  `LFA_ASSERT(a_release_has_cell, !release_i || inflight_q, clk_i, rst_ni)
  `LFA_ASSERT(a_one_cell_inflight, !(data_pop && inflight_q && !release_i), clk_i, rst_ni)
  `LFA_ASSERT(a_commit_not_in_sync_shadow, !(account && (shortfall_q != '0)), clk_i, rst_ni)
  `LFA_ASSERT(a_pop_has_head, !pop_i || head_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_c3_release_has_cell, !c3_release_i || c3_inflight_q, clk_i, rst_ni)
  `LFA_ASSERT(a_one_c3_inflight, !(c3_pop_i && c3_inflight_q && !c3_release_i), clk_i, rst_ni)
  `LFA_ASSERT(a_c3_pop_has_head, !c3_pop_i || c3_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_c3_queue_class, !c3_valid_o || (c3_head_o.hdr.cls == 2'd3), clk_i, rst_ni)
  `LFA_ASSERT(a_main_queue_lower,
              !head_valid_o || (head_o.kind != DK_DATA) || (head_data.hdr.cls != 2'd3), clk_i,
              rst_ni)
  `LFA_ASSERT(a_c3_queue_room, !push_c3 || (c3_count < C3_CNT_W'(C3_DESC_DEPTH)), clk_i, rst_ni)
  `LFA_ASSERT(a_started_cell_counted, !inflight_q || (main_cells_q != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_started_c3_counted, !c3_inflight_q || (c3_cells_q != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_hole_within_class, hole_cost_q <= HOLE_W'(occ_q[3]), clk_i, rst_ni)
  `LFA_COVER(c_c3_hole, c3_hole, clk_i, rst_ni)
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class_check
    `LFA_ASSERT(
        a_occupancy_balance,
        (received_q[cls] - returned_q[cls] - LCNT_W'(return_add_q[cls])) == LCNT_W'(occ_q[cls]),
        clk_i, rst_ni)
    // The limit follows LINK_ALLOC one cycle late, also when software moves it
    `LFA_ASSERT_NEXT(a_limit_is_alloc_plus_returned, 1'b1, rx_limit_q[cls] == $past(
                     LCNT_W'(alloc_i[cls]) + returned_q[cls]), clk_i, rst_ni)
  end

endmodule
