// Round-robin arbiter, priority moves past the last winner taken

`include "lfa_assert.svh"

module lfa_lrx_arb #(
    parameter int unsigned N = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    input  logic                               take_i,
    output logic [                      N-1:0] gnt_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] idx_o,
    output logic                               any_o
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  if ((1 << IDX_W) != N) begin : g_bad_size
    $error("lfa_lrx_arb: N must be a power of two of at least 2");
  end

  logic [IDX_W-1:0] last_q;

  // First request after the last winner, wrapping. N is a power of two, so the
  // index wraps by truncation.
  always_comb begin
    logic found;
    found = 1'b0;
    idx_o = '0;
    for (int unsigned step = 1; step <= N; step++) begin
      logic [IDX_W-1:0] candidate;
      candidate = last_q + IDX_W'(step);
      if (!found && req_i[candidate]) begin
        found = 1'b1;
        idx_o = candidate;
      end
    end
    any_o = found;
    gnt_o = '0;
    gnt_o[idx_o] = found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IDX_W'(N - 1);
    end else if (take_i && any_o) begin
      last_q <= idx_o;
    end
  end

  `LFA_ASSERT(a_grant_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `LFA_ASSERT(a_grant_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `LFA_ASSERT(a_take_has_winner, !take_i || any_o, clk_i, rst_ni)

endmodule
