// Register-file wrapper: one write and one read per cycle, read data the next cycle.
// A read of the address written in the same cycle returns the old contents, and read
// data holds until the next read.

`include "lfa_assert.svh"

module lfa_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);


  // Macro choice: 0 128x64, 1 64x64, 2 32x46, 3 flops. Every table of 32 entries
  // or more goes to macros whatever its size; only short queues stay in flops.
  localparam int unsigned KIND =
      (DEPTH < 32) ? 3 :
      (WIDTH <= 46 && DEPTH <= 32) ? 2 :
      (DEPTH > 64) ? 0 : 1;
  localparam int unsigned MACRO_DEPTH = (KIND == 0) ? 128 : (KIND == 1) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = (KIND == 2) ? 46 : 64;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (KIND == 3) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end else begin : g_macros
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
    logic [COLS*MACRO_WIDTH-1:0] wmask;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_q;

    assign wdata_pad = (COLS * MACRO_WIDTH)'(wdata_i);
    assign wmask = '1;

    if (ROWS > 1) begin : g_row_sel
      assign wrow = ROW_W'(waddr_i >> MACRO_AW);
      assign rrow = ROW_W'(raddr_i >> MACRO_AW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    assign rdata_o = row_rdata[rrow_q][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;
      logic row_wclk;
      logic row_rclk;
      assign row_we = we_i && (wrow == ROW_W'(row));
      assign row_re = re_i && (rrow == ROW_W'(row));

      // The macros charge energy on every clock edge, so each port clock runs only with its
      // enable. The read clock stopping is also what holds the read data.
      lfa_clk_gate u_wclk_gate (
          .clk_i    (clk_i),
          .en_i     (row_we),
          .test_en_i(1'b0),
          .gclk_o   (row_wclk)
      );

      lfa_clk_gate u_rclk_gate (
          .clk_i    (clk_i),
          .en_i     (row_re),
          .test_en_i(1'b0),
          .gclk_o   (row_rclk)
      );

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_rdata;
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;

        if (KIND == 0) begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk     (row_rclk),
              .wclk     (row_wclk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (MACRO_AW'(raddr_i)),
              .waddr_in (MACRO_AW'(waddr_i)),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(col_rdata)
          );
        end else if (KIND == 1) begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk     (row_rclk),
              .wclk     (row_wclk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (MACRO_AW'(raddr_i)),
              .waddr_in (MACRO_AW'(waddr_i)),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(col_rdata)
          );
        end else begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk     (row_rclk),
              .wclk     (row_wclk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (MACRO_AW'(raddr_i)),
              .waddr_in (MACRO_AW'(waddr_i)),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(col_rdata)
          );
        end
      end
    end
  end

  // Read data hold
  `LFA_ASSERT_NEXT(a_read_hold, !re_i, $stable(rdata_o), clk_i, 1'b1)

endmodule
