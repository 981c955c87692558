// Background walker over the VOQs, one per cycle: resync sweep, idle credit return
// and the end of each destination's guard time

`include "lfa_assert.svh"

module lfa_icred_walk
  import lfa_pkg::*;
#(
    localparam int unsigned NOW_W   = TIMER_W + 1,
    localparam int unsigned STAMP_W = NOW_W - VOQ_W
) (
    input  logic                     clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  timer_t                   resync_period_i,
    input  timer_t                   guard_time_i,
    input  timer_t                   idle_time_i,
    input  logic    [     NOW_W-1:0] now_i,
    input  logic                     enable_i,
    output voq_t                     walk_voq_o,
    // state of walk_voq_o
    input  logic    [IBUF_CNT_W-1:0] icnt_i,
    input  logic                     pend_zero_i,
    input  seq_t                     seq_i,
    input  seq_t                     ldem_i,
    input  logic    [   STAMP_W-1:0] stamp_i,
    input  epoch_t                   epoch_i,
    input  logic                     sync_i,
    input  logic                     peer_en_i,
    input  logic    [     NOW_W-1:0] gstamp_i,
    // another port writes this VOQ's counters this cycle
    input  logic                     block_i,
    input  logic                     ret_room_i,
    output logic                     report_o,
    output logic                     restart_o,
    output logic                     guard_end_o,
    output logic                     ret_push_o,
    output vs_msg_t                  ret_msg_o,
    output seq_t                     seq_new_o
);

  voq_t walk_q;
  node_t walk_node;
  class_t walk_class;
  timer_t resync_timer_q;
  logic resync_armed_q;
  logic resync_lap_q;
  logic [STAMP_W-1:0] now_coarse;
  logic [STAMP_W-1:0] idle_limit;

  assign walk_voq_o = walk_q;
  assign walk_node = voq_node(walk_q);
  assign walk_class = voq_class(walk_q);

  // Idle time is checked at the walker's pace, so it may run up to three laps long
  assign now_coarse = now_i[NOW_W-1:VOQ_W];
  assign idle_limit = STAMP_W'(idle_time_i >> VOQ_W) + STAMP_W'(2);
  assign seq_new_o = {seq_i[SEQ_W-1:2] + chunk_no_t'(1), 2'b00};

  // Resync sweep
  assign report_o = resync_lap_q && sync_i && peer_en_i &&
      ((icnt_i != '0) || !pend_zero_i || (ldem_i != seq_i));
  assign restart_o = resync_lap_q && peer_en_i && !sync_i && (walk_class == 2'd3);
  assign guard_end_o = (walk_class == 2'd0) && ((now_i - gstamp_i) >= NOW_W'(guard_time_i));

  // Credit return of a class 0 to 2 VOQ idle inside a granted chunk
  assign ret_push_o = (walk_class != 2'd3) && enable_i && peer_en_i && sync_i &&
      (icnt_i == '0) && pend_zero_i && (seq_i[1:0] != 2'd0) &&
      ((now_coarse - stamp_i) >= idle_limit) && ret_room_i && !block_i;

  assign ret_msg_o = '{
          peer: walk_node,
          cls: walk_class,
          epoch: epoch_i,
          sent: seq_new_o,
          demand: seq_new_o,
          skip: seq_i,
          restart: 1'b0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q         <= '0;
      resync_timer_q <= '0;
      resync_armed_q <= 1'b0;
      resync_lap_q   <= 1'b0;
    end else begin
      walk_q <= walk_q + voq_t'(1);
      if (resync_timer_q >= resync_period_i) begin
        resync_timer_q <= '0;
        resync_armed_q <= 1'b1;
      end else begin
        resync_timer_q <= resync_timer_q + timer_t'(1);
      end

      // A lap starts at VOQ 0 and sweeps every VOQ once
      if (walk_q == voq_t'(NUM_VOQ - 1)) begin
        resync_lap_q <= resync_armed_q;
        if (resync_timer_q < resync_period_i) begin
          resync_armed_q <= 1'b0;
        end
      end
    end
  end

  `LFA_ASSERT(a_return_partial, ret_push_o |-> (seq_i[1:0] != 2'd0) && (walk_class != 2'd3), clk_i,
              rst_ni)
  `LFA_ASSERT(a_return_idle, ret_push_o |-> (icnt_i == '0) && pend_zero_i, clk_i, rst_ni)
  `LFA_COVER(c_resync_lap, resync_lap_q && (walk_q == '0), clk_i, rst_ni)

endmodule
