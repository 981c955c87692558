// Free slot supply of the ingress buffer
//
// Slots come first from a counter over never-used slots, so nothing is swept at
// reset. Returned slots, up to four a cycle with the flush walker, gather in a
// small staging buffer and go four at a time into a ring in RAM, one word per
// cycle. A prefetch FIFO in front of it all offers a slot every cycle.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_ibuf_free
  import lfa_pkg::*;
#(
    parameter int unsigned RETURNS = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // offered slot
    output logic                    free_valid_o,
    output islot_t                  free_slot_o,
    input  logic                    free_take_i,
    // returned slots
    input  logic   [   RETURNS-1:0] ret_valid_i,
    input  islot_t [   RETURNS-1:0] ret_slot_i,
    output logic   [IBUF_CNT_W-1:0] free_slots_o
);

  localparam int unsigned RING_WAYS = 4;
  localparam int unsigned RING_DEPTH = IBUF_SLOTS / RING_WAYS;
  localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH);
  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH) + 1;
  localparam int unsigned PF_DEPTH = 8;
  localparam int unsigned PF_PTR_W = $clog2(PF_DEPTH);

  typedef logic [IBUF_CNT_W-1:0] count_t;
  typedef logic [STAGE_CNT_W-1:0] stage_cnt_t;
  typedef logic [PF_PTR_W-1:0] pf_ptr_t;
  typedef logic [PF_PTR_W:0] pf_cnt_t;
  typedef logic [RING_PTR_W-1:0] ring_ptr_t;

  // Never-used slots
  count_t                                 fresh_q;
  logic                                   fresh_avail;

  // Staging buffer
  islot_t     [          STAGE_DEPTH-1:0] stage_q;
  islot_t     [          STAGE_DEPTH-1:0] stage_d;
  stage_cnt_t                             stage_count_q;
  stage_cnt_t                             stage_count_d;
  stage_cnt_t                             stage_remove;

  // Ring
  ring_ptr_t                              ring_rd_q;
  ring_ptr_t                              ring_wr_q;
  logic       [             RING_PTR_W:0] ring_used_q;
  logic                                   ring_inflight_q;
  logic                                   ring_write;
  logic                                   ring_read;
  logic       [RING_WAYS*IBUF_SLOT_W-1:0] ring_wdata;
  logic       [RING_WAYS*IBUF_SLOT_W-1:0] ring_rdata;

  // Prefetch FIFO
  islot_t     [             PF_DEPTH-1:0] pf_q;
  pf_ptr_t                                pf_rd_q;
  pf_ptr_t                                pf_wr_q;
  pf_cnt_t                                pf_count_q;
  pf_cnt_t                                pf_push_count;
  logic                                   pf_room;
  logic                                   push_fresh;
  logic                                   push_stage;
  islot_t                                 push_slot;

  assign fresh_avail = fresh_q != count_t'(IBUF_SLOTS);

  // Source for the prefetch: a ring word that lands has its room reserved
  assign pf_room = !ring_inflight_q && (pf_count_q != pf_cnt_t'(PF_DEPTH));
  assign push_fresh = pf_room && fresh_avail;
  assign ring_write = stage_count_q >= stage_cnt_t'(RING_WAYS);
  assign push_stage = pf_room && !fresh_avail && !ring_write &&
      (stage_count_q != '0) && (ring_used_q == '0);

  always_comb begin
    push_slot = stage_q[0];
    if (push_fresh) begin
      push_slot = islot_t'(fresh_q);
    end
  end

  // Ring read needs room for a whole word besides one single push
  assign ring_read = !ring_inflight_q && (ring_used_q != '0) &&
      (pf_count_q <= pf_cnt_t'(PF_DEPTH - RING_WAYS - 1));

  // Staging: remove from the front, append returns behind
  assign stage_remove = ring_write ? stage_cnt_t'(RING_WAYS) : stage_cnt_t'(push_stage);

  always_comb begin
    stage_cnt_t fill;
    stage_d = stage_q;
    for (int idx = 0; idx < STAGE_DEPTH; idx++) begin
      if (idx + int'(stage_remove) < STAGE_DEPTH) begin
        stage_d[idx] = stage_q[idx+int'(stage_remove)];
      end
    end
    fill = stage_count_q - stage_remove;
    for (int ret = 0; ret < RETURNS; ret++) begin
      if (ret_valid_i[ret]) begin
        stage_d[fill[STAGE_CNT_W-2:0]] = ret_slot_i[ret];
        fill = fill + 1'b1;
      end
    end
    stage_count_d = fill;
  end

  // Staging, ring pointers and prefetch each have a gate that opens on their own moves
  logic stage_en;
  logic stage_clk;
  logic ring_clk;
  logic pf_clk;

  assign stage_en = (stage_remove != '0) || (|ret_valid_i) || !rst_ni;

  lfa_clk_gate u_stage_gate (
      .clk_i    (clk_i),
      .en_i     (stage_en),
      .test_en_i(1'b0),
      .gclk_o   (stage_clk)
  );

  always_ff @(posedge stage_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_count_q <= '0;
    end else begin
      stage_q <= stage_d;
      stage_count_q <= stage_count_d;
    end
  end

  // Ring of returned slots, four to a word
  always_comb begin
    for (int way = 0; way < RING_WAYS; way++) begin
      ring_wdata[way*IBUF_SLOT_W+:IBUF_SLOT_W] = stage_q[way];
    end
  end

  lfa_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_WAYS * IBUF_SLOT_W)
  ) u_ring_ram (
      .clk_i  (clk_i),
      .we_i   (ring_write),
      .waddr_i(ring_wr_q),
      .wdata_i(ring_wdata),
      .re_i   (ring_read),
      .raddr_i(ring_rd_q),
      .rdata_o(ring_rdata)
  );

  lfa_clk_gate u_ring_gate (
      .clk_i    (clk_i),
      .en_i     (ring_write || ring_read || ring_inflight_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (ring_clk)
  );

  always_ff @(posedge ring_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_rd_q <= '0;
      ring_wr_q <= '0;
      ring_used_q <= '0;
      ring_inflight_q <= 1'b0;
    end else begin
      ring_wr_q <= ring_wr_q + ring_ptr_t'(ring_write);
      ring_rd_q <= ring_rd_q + ring_ptr_t'(ring_read);
      ring_used_q <= ring_used_q + (RING_PTR_W + 1)'(ring_write) - (RING_PTR_W + 1)'(ring_read);
      ring_inflight_q <= ring_read;
    end
  end

  // Prefetch FIFO
  assign pf_push_count = ring_inflight_q ? pf_cnt_t'(RING_WAYS) :
      pf_cnt_t'(push_fresh || push_stage);

  lfa_clk_gate u_pf_gate (
      .clk_i    (clk_i),
      .en_i     (push_fresh || push_stage || ring_inflight_q || free_take_i || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (pf_clk)
  );

  always_ff @(posedge pf_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      pf_q <= '0;
      pf_rd_q <= '0;
      pf_wr_q <= '0;
      pf_count_q <= '0;
    end else begin
      if (push_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (ring_inflight_q) begin
        for (int way = 0; way < RING_WAYS; way++) begin
          pf_q[pf_wr_q+pf_ptr_t'(way)] <= ring_rdata[way*IBUF_SLOT_W+:IBUF_SLOT_W];
        end
      end else if (push_fresh || push_stage) begin
        pf_q[pf_wr_q] <= push_slot;
      end
      pf_wr_q <= pf_wr_q + pf_ptr_t'(pf_push_count);
      pf_rd_q <= pf_rd_q + pf_ptr_t'(free_take_i);
      pf_count_q <= pf_count_q + pf_push_count - pf_cnt_t'(free_take_i);
    end
  end

  assign free_valid_o = pf_count_q != '0;
  assign free_slot_o = pf_q[pf_rd_q];

  // Free slots held here, for the conservation check
  assign free_slots_o = count_t'(IBUF_SLOTS) - fresh_q + count_t'(pf_count_q) +
      count_t'(stage_count_q) + count_t'(ring_used_q) * count_t'(RING_WAYS) +
      (ring_inflight_q ? count_t'(RING_WAYS) : '0);

  // Assertions
  `LFA_ASSERT(a_stage_gate, !stage_en |-> (stage_d == stage_q) && (stage_count_d == stage_count_q),
              clk_i, rst_ni)
  `LFA_ASSERT(take_offered, free_take_i |-> free_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(stage_no_overflow, stage_count_d <= stage_cnt_t'(STAGE_DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(pf_no_overflow, pf_count_q <= pf_cnt_t'(PF_DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(ring_no_overflow, ring_write |-> ring_used_q < (RING_PTR_W + 1)'(RING_DEPTH), clk_i,
              rst_ni)
  `LFA_ASSERT(ring_word_apart, ring_write && ring_read |-> ring_wr_q != ring_rd_q, clk_i, rst_ni)
  `LFA_ASSERT(fresh_in_range, fresh_q <= count_t'(IBUF_SLOTS), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(free_valid_known, free_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(free_slot_known, free_valid_o |-> !$isunknown(free_slot_o), clk_i, rst_ni)
  `LFA_COVER(three_returns, &ret_valid_i, clk_i, rst_ni)
  `LFA_COVER(ring_used, ring_inflight_q, clk_i, rst_ni)
  `LFA_COVER(stage_direct, push_stage, clk_i, rst_ni)

endmodule
