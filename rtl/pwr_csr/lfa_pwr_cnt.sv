// Event counter bank: 32-bit saturating counters, each behind its own clock
// gate that opens only in a cycle with an event or a clear.

`include "lfa_assert.svh"

module lfa_pwr_cnt
  import lfa_pkg::*;
#(
    parameter int unsigned INC_W = 4,
    parameter logic [NUM_COUNTERS-1:0] COUNTER_MAPPED = '1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [NUM_COUNTERS-1:0][INC_W-1:0] inc_i,
    input  logic [NUM_COUNTERS-1:0]            clear_i,
    output logic [NUM_COUNTERS-1:0][     31:0] count_o
);

  logic [NUM_COUNTERS-1:0][31:0] cnt_q;

  // Gates stay open in reset so that flops behind them reset even when rst_ni
  // never falls, as at the start of a simulation

  // A clear wins over an event in the same cycle
  for (genvar idx = 0; idx < NUM_COUNTERS; idx++) begin : g_cnt
    if (COUNTER_MAPPED[idx]) begin : g_mapped
      logic        enable;
      logic        gclk;
      logic [31:0] count_q;
      logic [32:0] sum;

      assign enable = clear_i[idx] || (inc_i[idx] != '0) || !rst_ni;
      assign sum    = {1'b0, count_q} + 33'(inc_i[idx]);

      lfa_clk_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (enable),
          .test_en_i(1'b0),
          .gclk_o   (gclk)
      );

      always_ff @(posedge gclk or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else if (clear_i[idx]) begin
          count_q <= '0;
        end else begin
          count_q <= sum[32] ? '1 : sum[31:0];
        end
      end

      assign cnt_q[idx] = count_q;

      `LFA_ASSERT_NEXT(clear_reads_zero, clear_i[idx], cnt_q[idx] == '0, clk_i, rst_ni)
      `LFA_ASSERT_NEXT(saturates, !clear_i[idx] && cnt_q[idx] == '1, cnt_q[idx] == '1, clk_i,
                       rst_ni)
    end else begin : g_hole
      logic unused_clear;

      assign cnt_q[idx]   = '0;
      assign unused_clear = clear_i[idx];
      `LFA_ASSERT(no_event, inc_i[idx] == '0, clk_i, rst_ni)
    end
  end

  assign count_o = cnt_q;

endmodule
