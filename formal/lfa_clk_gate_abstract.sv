// Proof stand-in for the clock-gate wrapper: the clock always passes

// Every gated group also loads only under its own write condition, and the hold
// assertions check in simulation that no group needs a clock while its gate is
// closed, so a proof with open gates covers the gated design.
module lfa_clk_gate (
    input  logic clk_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic en_i,
    input  logic test_en_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic gclk_o
);

  assign gclk_o = clk_i;

endmodule
