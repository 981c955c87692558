// Gate check: the flops behind a clock gate would load their own value while it is off

`include "lfa_formal.svh"

module lfa_gate_props #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_i
);

  // Checked from the first cycle out of reset, so no live flag here
`ifdef FORMAL
  p_gate_hold :
  assert property (@(posedge clk_i) !rst_ni || en_i || d_i == q_i);
`else
  p_gate_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i || d_i == q_i)
  else $error("%m: p_gate_hold");
`endif

endmodule
