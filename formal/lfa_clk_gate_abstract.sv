// Proof stand-in for the clock gate wrapper

// The gated flops load every cycle here. Each gate has an lfa_gate_props checker
// that proves its flops would load their own value whenever the enable is low, so
// the stand-in changes no trace of the gated design.
module lfa_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic gclk_o
);

  assign gclk_o = clk_i;

endmodule
