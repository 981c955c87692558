// Admission accounting of the shared ingress buffer. We keep the reserve in
// force per class, build the free shared count F in two registered stages from
// the class occupancy, and hand lfa_seg flags that need no arithmetic in its
// decision: reserve room, a free shared slot, and the two dynamic limits.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_ibuf_admit
  import lfa_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // admission fields
    input  logic   [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] reserve_i,
    input  logic   [NUM_CLASSES-1:0][   SHIFT_W-1:0] class_shift_i,
    input  logic   [NUM_CLASSES-1:0][   SHIFT_W-1:0] voq_shift_i,
    // class occupancy, and a strobe in the cycles at whose end it changes
    input  logic   [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] occ_i,
    input  logic                                     occ_moved_i,
    input  logic                                     take_i,
    input  class_t                                   take_class_i,
    // flags for lfa_seg and the VOQ limits for lfa_ibuf_voq
    output logic   [NUM_CLASSES-1:0]                 reserve_room_o,
    output logic                                     shared_room_o,
    output logic   [NUM_CLASSES-1:0]                 class_over_o,
    output logic   [NUM_CLASSES-1:0]                 class_full_o,
    output logic   [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] voq_limit_o
);

  localparam int unsigned HELD_W = IBUF_CNT_W + 2;
  localparam int unsigned WIDE_W = IBUF_CNT_W + 16;

  typedef logic [IBUF_CNT_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;

  // F scaled by 2^(k - 4), saturated above every count
  function automatic count_t scale(logic [SHIFT_W-1:0] k, count_t x);
    logic [WIDE_W-1:0] wide;
    wide = WIDE_W'(x) << k;
    wide = wide >> 4;
    if (wide[WIDE_W-1:IBUF_CNT_W] != '0) begin
      return '1;
    end
    return wide[IBUF_CNT_W-1:0];
  endfunction

  // Reserve in force
  count_t [NUM_CLASSES-1:0]              climb_q;
  count_t [NUM_CLASSES-1:0]              climb_d;
  count_t [NUM_CLASSES-1:0]              res;
  logic   [NUM_CLASSES-1:0]              climb_need;
  logic                                  climb_go;
  class_t                                climb_class;

  // Shared takes of the two cycles the pipeline has not seen
  logic                                  shared_take;
  logic   [            1:0]              shared_take_q;

  // Stages A and B
  count_t [NUM_CLASSES-1:0]              use_d;
  count_t [NUM_CLASSES-1:0]              use_q;
  held_t                                 held_d;
  held_t                                 held_q;
  count_t                                free_d;
  count_t                                free_q;
  logic   [NUM_CLASSES-1:0]              class_over_d;
  logic   [NUM_CLASSES-1:0]              class_over_q;
  logic   [NUM_CLASSES-1:0]              class_full_d;
  logic   [NUM_CLASSES-1:0]              class_full_q;
  count_t [NUM_CLASSES-1:0]              voq_limit_d;
  count_t [NUM_CLASSES-1:0]              voq_limit_q;

  // Fields the stages last saw
  count_t [NUM_CLASSES-1:0]              reserve_seen_q;
  logic   [NUM_CLASSES-1:0][SHIFT_W-1:0] class_shift_seen_q;
  logic   [NUM_CLASSES-1:0][SHIFT_W-1:0] voq_shift_seen_q;
  logic                                  fields_moved;
  logic                                  fields_moved_q;
  logic                                  moved_q;
  logic                                  moved2_q;

  // Reserve check
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      res[cls] = (reserve_i[cls] < climb_q[cls]) ? reserve_i[cls] : climb_q[cls];
      reserve_room_o[cls] = occ_i[cls] < res[cls];
      climb_need[cls] = reserve_i[cls] > climb_q[cls];
    end
  end

  assign shared_room_o = free_q > count_t'(shared_take_q[0]) + count_t'(shared_take_q[1]);

  // A raised reserve climbs one slot in a cycle with a free shared slot and no shared take
  always_comb begin
    climb_class = '0;
    for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
      if (climb_need[cls]) begin
        climb_class = class_t'(cls);
      end
    end
  end

  assign climb_go = shared_room_o && (|climb_need) && !(take_i && !reserve_room_o[take_class_i]);
  assign shared_take = (take_i && !reserve_room_o[take_class_i]) || climb_go;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      climb_d[cls] = res[cls];
      if (climb_go && (climb_class == class_t'(cls))) begin
        climb_d[cls] = climb_q[cls] + 1'b1;
      end
    end
  end

  // The climb register starts above every reserve, so the reset value is in force at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      climb_q <= '1;
      shared_take_q <= '0;
      moved_q <= 1'b1;
      moved2_q <= 1'b1;
      fields_moved_q <= 1'b0;
    end else begin
      climb_q <= climb_d;
      shared_take_q <= {shared_take_q[0], shared_take};
      moved_q <= occ_moved_i || climb_go;
      moved2_q <= moved_q;
      fields_moved_q <= fields_moved;
    end
  end

  // Stage A: shared use and the slots held against the buffer
  always_comb begin
    held_d = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      use_d[cls] = (occ_i[cls] > res[cls]) ? occ_i[cls] - res[cls] : '0;
      held_d = held_d + ((occ_i[cls] > res[cls]) ? held_t'(occ_i[cls]) : held_t'(res[cls]));
    end
  end

  // Stage B: F and the limits it sets
  always_comb begin
    free_d = (held_q >= held_t'(IBUF_SLOTS)) ? '0 : count_t'(held_t'(IBUF_SLOTS) - held_q);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      count_t limit;
      limit = scale(class_shift_i[cls], free_d);
      class_over_d[cls] = use_q[cls] >= limit;
      class_full_d[cls] = {1'b0, use_q[cls]} >= ({1'b0, limit} + (IBUF_CNT_W + 1)'(ADMIT_HEADROOM));
      voq_limit_d[cls] = scale(voq_shift_i[cls], free_d);
    end
  end

  // Both stages run for two cycles after the occupancy, a reserve or a field moves
  logic stage_en;
  logic stage_clk;

  assign fields_moved = (reserve_i != reserve_seen_q) || (class_shift_i != class_shift_seen_q) ||
      (voq_shift_i != voq_shift_seen_q);
  assign stage_en = moved_q || moved2_q || fields_moved || fields_moved_q || !rst_ni;

  lfa_clk_gate u_stage_gate (
      .clk_i    (clk_i),
      .en_i     (stage_en),
      .test_en_i(1'b0),
      .gclk_o   (stage_clk)
  );

  // Until the stages have run, nothing is lent out of the shared slots
  always_ff @(posedge stage_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
      held_q <= held_t'(IBUF_SLOTS);
      free_q <= '0;
      class_over_q <= '1;
      class_full_q <= '1;
      voq_limit_q <= '0;
      reserve_seen_q <= '0;
      class_shift_seen_q <= '0;
      voq_shift_seen_q <= '0;
    end else begin
      use_q <= use_d;
      held_q <= held_d;
      free_q <= free_d;
      class_over_q <= class_over_d;
      class_full_q <= class_full_d;
      voq_limit_q <= voq_limit_d;
      reserve_seen_q <= reserve_i;
      class_shift_seen_q <= class_shift_i;
      voq_shift_seen_q <= voq_shift_i;
    end
  end

  assign class_over_o = class_over_q;
  assign class_full_o = class_full_q;
  assign voq_limit_o  = voq_limit_q;

  // Assertions
`ifndef SYNTHESIS
  held_t held_now;

  always_comb begin
    held_now = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      held_now = held_now + ((occ_i[cls] > res[cls]) ? held_t'(occ_i[cls]) : held_t'(res[cls]));
    end
  end

  `LFA_ASSERT(a_reserves_kept, held_now <= held_t'(IBUF_SLOTS), clk_i, rst_ni)
  `LFA_ASSERT(a_shared_room_safe, shared_room_o |-> held_now < held_t'(IBUF_SLOTS), clk_i, rst_ni)
  `LFA_ASSERT(a_stage_gate, !stage_en |-> (use_d == use_q) && (held_d == held_q), clk_i, rst_ni)
`endif
  `LFA_ASSERT(a_climb_one, climb_go |-> !(take_i && !reserve_room_o[take_class_i]), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_flags_known, {reserve_room_o, shared_room_o, class_over_o, class_full_o},
                    clk_i, rst_ni)
  `LFA_COVER(c_climb, climb_go, clk_i, rst_ni)
  `LFA_COVER(c_shared_full, !shared_room_o && (occ_i != '0), clk_i, rst_ni)

endmodule
