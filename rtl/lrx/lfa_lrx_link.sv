// One receive link: framing, receive buffer, descriptor queue and credit
//
// Checked cells are written to a 2 KB ring of host-beat rows and described in
// a descriptor queue in arrival order. We count granules per class as they
// are committed, buffered, returned and settled by LINK_SYNC, and publish the
// cumulative limit (allocation plus granules returned) for LINK_CREDIT.
// While the link is idle, parked or not, all of this stops on a gated clock.

`include "lfa_assert.svh"

module lfa_lrx_link
  import lfa_pkg::*;
  import lfa_lrx_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    input  node_t                                   node_id_i,
    input  logic      [NUM_CLASSES-1:0][       7:0] alloc_i,
    input  logic                                    link_up_i,
    input  logic                                    rx_valid_i,
    output logic                                    rx_ready_o,
    input  logic      [     LINK_W-1:0]             rx_data_i,
    input  logic                                    link_clear_i,
    input  logic                                    link_ready_i,
    output logic                                    head_valid_o,
    output lrx_desc_t                               head_o,
    input  logic                                    pop_i,
    input  logic                                    release_i,
    input  logic                                    rd_en_i,
    input  ring_row_t                               rd_addr_i,
    output logic      [     HOST_W-1:0]             rd_data_o,
    output logic                                    msg_valid_o,
    output link_msg_t                               msg_o,
    output logic      [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_o,
    output logic                                    hdr_fail_o,
    output logic                                    hunt_word_o,
    output logic                                    crc_fail_o,
    output logic                                    overrun_o,
    output logic                                    link_init_o
);

  localparam class_t CTRL_CLASS = class_t'(NUM_CLASSES - 1);

  logic [NUM_CLASSES-1:0][8:0] occ_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] received_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] returned_q;
  logic [NUM_CLASSES-1:0][5:0] return_add_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] shortfall_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_q;

  ring_ptr_t head_q;
  ring_ptr_t flush_head_q;
  logic inflight_q;
  logic inflight_stale_q;
  class_t inflight_class_q;
  logic [COST_W-1:0] inflight_cost_q;
  ring_ptr_t inflight_end_q;

  ring_ptr_t commit_ptr;
  ring_ptr_t ring_used;
  ring_ptr_t ring_free;
  logic [DESC_CNT_W-1:0] desc_count;
  logic desc_free;

  logic ram_we;
  ring_row_t ram_waddr;
  logic [HOST_W-1:0] ram_wdata;
  logic push;
  lrx_desc_t push_desc;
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

  assign busy = head_valid_o || inflight_q || (return_add_q != '0) || (shortfall_q != '0) ||
      (limit_moves != '0);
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

  assign ring_used = commit_ptr - head_q;
  assign ring_free = ring_ptr_t'(RING_ROWS) - ring_used;
  assign desc_free = desc_count < DESC_CNT_W'(DESC_DEPTH);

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

  lfa_lrx_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk_i      (gclk),
      .rst_ni     (rst_ni),
      .flush_i    (link_clear_i),
      .push_i     (push),
      .push_data_i(push_desc),
      .pop_i      (pop_i),
      .valid_o    (head_valid_o),
      .data_o     (head_o),
      .count_o    (desc_count)
  );

  // Cell leaving towards rob or a control consumer
  data_desc_t head_data;
  logic data_pop;
  logic ctrl_pop;
  logic release_counts;

  assign head_data = data_desc_t'(head_o.body[DATA_DESC_W-1:0]);
  assign data_pop = pop_i && (head_o.kind == DK_DATA);
  assign ctrl_pop = pop_i && (head_o.kind != DK_DATA);
  assign release_counts = release_i && !inflight_stale_q;

  // A clear leaves a cell already handed to the reader in the ring. Its rows
  // and the flushed cells behind it stay counted as used until it is
  // released, so new cells never overwrite it.
  logic inflight_after;

  assign inflight_after = (inflight_q && !release_i) || data_pop;

  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      flush_head_q <= '0;
      inflight_q <= 1'b0;
      inflight_stale_q <= 1'b0;
      inflight_class_q <= '0;
      inflight_cost_q <= '0;
      inflight_end_q <= '0;
    end else begin
      if (inflight_q != inflight_after) begin
        inflight_q <= inflight_after;
      end
      if (release_i) begin
        head_q <= inflight_stale_q ? flush_head_q : inflight_end_q;
        inflight_stale_q <= 1'b0;
      end
      if (data_pop) begin
        inflight_class_q <= head_data.hdr.cls;
        inflight_cost_q  <= data_cost(head_data.hdr.len_m1[7:4]);
        inflight_end_q   <= head_data.start + data_rows(head_data.hdr.len_m1);
      end
      if (link_clear_i) begin
        flush_head_q <= commit_ptr;
        inflight_stale_q <= inflight_after;
        if (!inflight_after) begin
          head_q <= commit_ptr;
        end
      end
    end
  end

  // Granule accounting per class
  logic [NUM_CLASSES-1:0][8:0] occ_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] received_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] returned_d;
  logic [NUM_CLASSES-1:0][5:0] return_add_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] shortfall_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_d;
  logic count_en;
  logic count_clk;

  always_comb begin
    logic [8:0] occ_add;
    logic [8:0] occ_sub;
    logic [5:0] ret_add;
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
          ret_add = 6'(account_cost);
        end
      end
      if (release_counts && inflight_class_q == class_t'(cls)) begin
        occ_sub = 9'(inflight_cost_q);
        ret_add = ret_add + 6'(inflight_cost_q);
      end
      if (ctrl_pop && cls == int'(CTRL_CLASS)) begin
        occ_sub = occ_sub + 9'd1;
        ret_add = ret_add + 6'd1;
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
  assign count_en = (gate_en && (link_clear_i || account || release_counts || ctrl_pop || sync ||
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
  `LFA_ASSERT(a_gate_open_on_word, gate_en || !(rx_valid_i || link_clear_i || pop_i || rd_en_i),
              clk_i, rst_ni)
  `LFA_ASSERT(a_ring_not_overfilled, ring_used <= ring_ptr_t'(RING_ROWS), clk_i, rst_ni)
  `LFA_ASSERT(a_release_has_cell, !release_i || inflight_q, clk_i, rst_ni)
  `LFA_ASSERT(a_one_cell_inflight, !(data_pop && inflight_q && !release_i), clk_i, rst_ni)
  `LFA_ASSERT(a_commit_not_in_sync_shadow, !(account && (shortfall_q != '0)), clk_i, rst_ni)
  `LFA_ASSERT(a_pop_has_head, !pop_i || head_valid_o, clk_i, rst_ni)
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
