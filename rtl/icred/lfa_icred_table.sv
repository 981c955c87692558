// One per-VOQ table: a single write port and one register-file copy per reader

`include "lfa_assert.svh"

module lfa_icred_table #(
    parameter  int unsigned WIDTH   = 16,
    parameter  int unsigned READERS = 1,
    localparam int unsigned DEPTH   = lfa_pkg::NUM_VOQ,
    localparam int unsigned ADDR_W  = lfa_pkg::VOQ_W
) (
    input  logic                           clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                           we_i,
    input  logic [ ADDR_W-1:0]             waddr_i,
    input  logic [  WIDTH-1:0]             wdata_i,
    input  logic [READERS-1:0]             re_i,
    input  logic [READERS-1:0][ADDR_W-1:0] raddr_i,
    // contents after every write up to the end of the read cycle
    output logic [READERS-1:0][ WIDTH-1:0] rdata_o
);

  // Write of the read cycle, which the macro does not return
  logic we_q;
  logic [ADDR_W-1:0] waddr_q;
  logic [WIDTH-1:0] wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= we_i;
    end
  end

  logic write_clk;

  lfa_clk_gate u_write_gate (
      .clk_i    (clk_i),
      .en_i     (we_i),
      .test_en_i(1'b0),
      .gclk_o   (write_clk)
  );

  always_ff @(posedge write_clk) begin
    waddr_q <= waddr_i;
    wdata_q <= wdata_i;
  end

  for (genvar k = 0; k < READERS; k++) begin : g_copy
    logic [ADDR_W-1:0] raddr_q;
    logic [ WIDTH-1:0] ram_rdata;

    lfa_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i[k]),
        .raddr_i(raddr_i[k]),
        .rdata_o(ram_rdata)
    );

    logic read_clk;

    lfa_clk_gate u_read_gate (
        .clk_i    (clk_i),
        .en_i     (re_i[k]),
        .test_en_i(1'b0),
        .gclk_o   (read_clk)
    );

    always_ff @(posedge read_clk) begin
      raddr_q <= raddr_i[k];
    end

    assign rdata_o[k] = (we_q && (waddr_q == raddr_q)) ? wdata_q : ram_rdata;
  end

  `LFA_ASSERT_KNOWN(a_we_known, we_i, clk_i, rst_ni)

endmodule
