// Single-port RAM wrapper: one read or one write per cycle, read data the next cycle.
// Read data holds until the next read or write.

`include "lfa_assert.svh"

module lfa_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);


  // Macro choice: 0 256x256, 1 64x256, 2 256x128, 3 256x64, 4 256x32, 5 flops
  localparam int unsigned KIND =
      (DEPTH * WIDTH <= 4096) ? 5 :
      (WIDTH % 256 == 0 && DEPTH > 64) ? 0 :
      (WIDTH % 256 == 0) ? 1 :
      (WIDTH % 128 == 0) ? 2 :
      (WIDTH % 64 == 0) ? 3 :
      (WIDTH <= 32) ? 4 : 3;
  localparam int unsigned MACRO_DEPTH = (KIND == 1) ? 64 : 256;
  localparam int unsigned MACRO_WIDTH =
      (KIND == 0 || KIND == 1) ? 256 : (KIND == 2) ? 128 : (KIND == 3) ? 64 : 32;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (KIND == 5) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end else begin : g_macros
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;
    logic [MACRO_AW-1:0] macro_addr;

    assign wdata_pad  = (COLS * MACRO_WIDTH)'(wdata_i);
    assign macro_addr = MACRO_AW'(addr_i);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(addr_i >> MACRO_AW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_sel_q <= row_sel;
      end
    end

    assign rdata_o = row_rdata[row_sel_q][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      logic row_clk;
      assign row_en = en_i && (row_sel == ROW_W'(row));

      // The macros charge energy on every clock edge, so the clock runs only with an access.
      // A write to the row last read therefore changes the read data.
      lfa_clk_gate u_clk_gate (
          .clk_i    (clk_i),
          .en_i     (row_en),
          .test_en_i(1'b0),
          .gclk_o   (row_clk)
      );

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_wdata;
        logic [MACRO_WIDTH-1:0] col_rdata;
        assign col_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;

        if (KIND == 0) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 1) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 2) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 3) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
      end
    end
  end

  // Read data hold
  `LFA_ASSERT_NEXT(a_read_hold, !en_i, $stable(rdata_o), clk_i, 1'b1)

endmodule
