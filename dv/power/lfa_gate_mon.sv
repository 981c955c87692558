// Bound into every lfa_clk_gate: counts the cycles of the measurement window
// in which the gate passes the clock

module lfa_gate_mon (
    input logic clk_i,
    input logic en_i,
    input logic test_en_i
);

  longint unsigned cycles;
  longint unsigned enabled;

  initial begin
    cycles  = 0;
    enabled = 0;
  end

  // Sampled like the gate's own latch, at the rising edge
  always @(posedge clk_i) begin
    if (lfa_power_pkg::measure) begin
      cycles++;
      if (en_i || test_en_i) enabled++;
    end
  end

  final $display("GATE %m %0d %0d", enabled, cycles);

endmodule
