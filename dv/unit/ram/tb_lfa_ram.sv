// Unit testbench of the RAM wrappers: every macro kind and the flop kinds, with idle cycles in
// which the read data must hold behind the gated macro clocks

`timescale 1ns / 1ps

module tb_lfa_ram;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RF_CONFIGS = 5;
  localparam int unsigned SP_CONFIGS = 6;

  logic clk;
  logic run;
  int unsigned rf_reads[RF_CONFIGS];
  int unsigned rf_errors[RF_CONFIGS];
  int unsigned sp_reads[SP_CONFIGS];
  int unsigned sp_errors[SP_CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Register files: two rows of two 128x64 columns, 64x64, 32x46, three rows of 128x64, flops
  lfa_ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(100)
  ) u_rf_128x64 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (rf_reads[0]),
      .errors_o(rf_errors[0])
  );

  lfa_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_rf_64x64 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (rf_reads[1]),
      .errors_o(rf_errors[1])
  );

  lfa_ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(40)
  ) u_rf_32x46 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (rf_reads[2]),
      .errors_o(rf_errors[2])
  );

  lfa_ram_1r1w_check #(
      .DEPTH(384),
      .WIDTH(64)
  ) u_rf_rows (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (rf_reads[3]),
      .errors_o(rf_errors[3])
  );

  lfa_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(12)
  ) u_rf_flops (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (rf_reads[4]),
      .errors_o(rf_errors[4])
  );

  // Single-port RAMs: two rows of 256x256, 64x256, 256x128, 256x64, 256x32, flops
  lfa_ram_sp_check #(
      .DEPTH(512),
      .WIDTH(256)
  ) u_sp_256x256 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (sp_reads[0]),
      .errors_o(sp_errors[0])
  );

  lfa_ram_sp_check #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_sp_64x256 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (sp_reads[1]),
      .errors_o(sp_errors[1])
  );

  lfa_ram_sp_check #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_sp_256x128 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (sp_reads[2]),
      .errors_o(sp_errors[2])
  );

  lfa_ram_sp_check #(
      .DEPTH(256),
      .WIDTH(192)
  ) u_sp_256x64 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (sp_reads[3]),
      .errors_o(sp_errors[3])
  );

  lfa_ram_sp_check #(
      .DEPTH(256),
      .WIDTH(24)
  ) u_sp_256x32 (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (sp_reads[4]),
      .errors_o(sp_errors[4])
  );

  lfa_ram_sp_check #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_sp_flops (
      .clk_i   (clk),
      .run_i   (run),
      .reads_o (sp_reads[5]),
      .errors_o(sp_errors[5])
  );

  initial begin
    int unsigned seed;
    int unsigned errors;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    run = 1'b0;
    repeat (4) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    errors = 0;
    for (int i = 0; i < RF_CONFIGS; i++) begin
      $display("register file %0d: %0d checked cycles, %0d errors", i, rf_reads[i], rf_errors[i]);
      errors += rf_errors[i];
      if (rf_reads[i] == 0) begin
        $display("ERROR register file %0d checked no cycle", i);
        errors++;
      end
    end
    for (int i = 0; i < SP_CONFIGS; i++) begin
      $display("single-port RAM %0d: %0d checked cycles, %0d errors", i, sp_reads[i], sp_errors[i]);
      errors += sp_errors[i];
      if (sp_reads[i] == 0) begin
        $display("ERROR single-port RAM %0d checked no cycle", i);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
