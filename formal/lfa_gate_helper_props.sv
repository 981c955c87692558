// Helper invariants for the induction of the gate checks

`include "lfa_formal.svh"

module lfa_gate_helper_props #(
    parameter int unsigned COUNT = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [COUNT-1:0] hold_i
);

  for (genvar i = 0; i < COUNT; i++) begin : g_hold
`ifdef FORMAL
    p_gate_helper :
    assert property (@(posedge clk_i) !rst_ni || hold_i[i]);
`else
    p_gate_helper :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i[i])
    else $error("%m: p_gate_helper");
`endif
  end

endmodule
