// Egress grant pacer, a token bucket in sixteenths of a byte

`include "lfa_assert.svh"

module lfa_egrant_pacer
  import lfa_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [RATE_W-1:0] rate_i,
    input  logic              take_i,
    input  logic              take_forced_i,
    input  logic              refund_valid_i,
    input  logic [      10:0] used_bytes_i,
    output logic              ok_low_o,
    output logic              ok_top_o
);

  localparam int unsigned TOKEN_W = 20;
  localparam int unsigned FRAC = 16;
  localparam int signed COST = CHUNK_BYTES * FRAC;
  localparam int signed DEPTH = 4 * COST;
  localparam int signed DEBT = 4 * COST;

  typedef logic signed [TOKEN_W-1:0] token_t;

  token_t tokens_q;
  token_t tokens_d;
  token_t after_take;
  logic   take;
  logic   low_one_q;
  logic   low_two_q;
  logic   top_one_q;
  logic   top_two_q;

  assign take = take_i || take_forced_i;

  // Update
  always_comb begin
    tokens_d = tokens_q;
    if (tokens_q < token_t'(DEPTH)) begin
      tokens_d = tokens_d + token_t'({1'b0, rate_i});
    end
    if (refund_valid_i) begin
      tokens_d = tokens_d + token_t'((CHUNK_BYTES - 32'(used_bytes_i)) * FRAC);
    end
    if (take) begin
      tokens_d = tokens_d - token_t'(COST);
    end
    if (tokens_d > token_t'(DEPTH)) begin
      tokens_d = token_t'(DEPTH);
    end
    // A forced take (standing credit of a restart) never pushes the debt past its bound
    if (take_forced_i && tokens_d < -token_t'(DEBT)) begin
      tokens_d = -token_t'(DEBT);
    end
  end

  // Headroom flags, one grant in flight
  assign after_take = take ? tokens_q - token_t'(COST) : tokens_q;

  // A full bucket with no take or refund holds still, so the gate closes at idle
  logic [3:0] flags_d;
  logic pacer_en;
  logic pacer_clk;

  assign flags_d = {
    after_take >= token_t'(COST),
    after_take >= token_t'(2 * COST),
    after_take >= token_t'(COST - DEBT),
    after_take >= token_t'(2 * COST - DEBT)
  };
  assign pacer_en = (tokens_d != tokens_q) ||
      (flags_d != {low_one_q, low_two_q, top_one_q, top_two_q}) || !rst_ni;

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (pacer_en),
      .test_en_i(1'b0),
      .gclk_o   (pacer_clk)
  );

  always_ff @(posedge pacer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q  <= '0;
      low_one_q <= 1'b0;
      low_two_q <= 1'b0;
      top_one_q <= 1'b0;
      top_two_q <= 1'b0;
    end else begin
      tokens_q <= tokens_d;
      {low_one_q, low_two_q, top_one_q, top_two_q} <= flags_d;
    end
  end

  assign ok_low_o = low_two_q || (low_one_q && !take);
  assign ok_top_o = top_two_q || (top_one_q && !take);

  `LFA_ASSERT(a_pacer_debt_bound, tokens_q >= -token_t'(DEBT), clk_i, rst_ni)
  `LFA_ASSERT(a_pacer_depth_bound, tokens_q <= token_t'(DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(a_pacer_used_range, refund_valid_i |-> used_bytes_i <= 11'(CHUNK_BYTES), clk_i,
              rst_ni)

endmodule
