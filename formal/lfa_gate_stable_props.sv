// Gate check for flops without a next-value signal: they keep their value after a closed cycle

`include "lfa_formal.svh"

module lfa_gate_stable_props #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic [WIDTH-1:0] q_i
);

  // In the proofs the gate is a wire, so this is what a closed gate must not change. With the
  // real wrapper in simulation it only checks that the wrapper holds the flops.
`ifdef FORMAL
  logic live_q;
  logic en_q;
  logic [WIDTH-1:0] q_q;

  always_ff @(posedge clk_i) begin
    live_q <= rst_ni;
    en_q <= en_i;
    q_q <= q_i;
  end

  p_gate_hold :
  assert property (@(posedge clk_i) !rst_ni || !live_q || en_q || q_i == q_q);
`else
  p_gate_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i |=> q_i == $past(q_i))
  else $error("%m: p_gate_hold");
`endif

endmodule
