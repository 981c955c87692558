// Background walkers over the VOQs. The fast one moves every cycle and handles
// RESTART repeats and the end of each destination's guard time from flags only.
// The sweep moves when the report stage takes its VOQ and drives the resync
// reports and credit returns, which need the tables.

`include "lfa_assert.svh"

module lfa_icred_walk
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic   clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  timer_t resync_period_i,
    input  timer_t guard_time_i,
    input  now_t   now_i,
    output voq_t   walk_voq_o,
    // destination of walk_voq_o
    input  logic   sync_i,
    input  logic   peer_en_i,
    input  now_t   gstamp_i,
    output logic   restart_o,
    output logic   guard_end_o,
    // sweep of the report stage
    input  logic   step_i,
    output voq_t   sweep_voq_o,
    output logic   sweep_lap_o
);

  voq_t   walk_q;
  voq_t   sweep_q;
  class_t walk_class;
  timer_t resync_timer_q;
  logic   resync_due;
  logic   walk_armed_q;
  logic   walk_lap_q;
  logic   sweep_armed_q;
  logic   sweep_lap_q;

  assign walk_voq_o  = walk_q;
  assign sweep_voq_o = sweep_q;
  assign sweep_lap_o = sweep_lap_q;
  assign walk_class  = voq_class(walk_q);
  assign resync_due  = resync_timer_q >= resync_period_i;

  assign restart_o   = walk_lap_q && peer_en_i && !sync_i && (walk_class == 2'd3);
  assign guard_end_o = (walk_class == 2'd0) && ((now_i - gstamp_i) >= now_t'(guard_time_i));

  // A lap starts at VOQ 0 and visits every VOQ once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q         <= '0;
      sweep_q        <= '0;
      resync_timer_q <= '0;
      walk_armed_q   <= 1'b0;
      walk_lap_q     <= 1'b0;
      sweep_armed_q  <= 1'b0;
      sweep_lap_q    <= 1'b0;
    end else begin
      resync_timer_q <= resync_due ? '0 : resync_timer_q + timer_t'(1);

      walk_q <= walk_q + voq_t'(1);
      if (resync_due) begin
        walk_armed_q <= 1'b1;
      end
      if (walk_q == voq_t'(NUM_VOQ - 1)) begin
        walk_lap_q <= walk_armed_q;
        if (!resync_due) begin
          walk_armed_q <= 1'b0;
        end
      end

      if (resync_due) begin
        sweep_armed_q <= 1'b1;
      end
      if (step_i) begin
        sweep_q <= sweep_q + voq_t'(1);
        if (sweep_q == voq_t'(NUM_VOQ - 1)) begin
          sweep_lap_q <= sweep_armed_q;
          if (!resync_due) begin
            sweep_armed_q <= 1'b0;
          end
        end
      end
    end
  end

  `LFA_ASSERT_KNOWN(a_step_known, step_i, clk_i, rst_ni)
  `LFA_COVER(c_resync_lap, walk_lap_q && (walk_q == '0), clk_i, rst_ni)
  `LFA_COVER(c_sweep_lap, sweep_lap_q && (sweep_q == '0) && step_i, clk_i, rst_ni)

endmodule
