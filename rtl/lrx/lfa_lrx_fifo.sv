// First-word-fall-through FIFO kept in a register-file macro
//
// Entries live in the RAM and the two oldest are staged in flops, so the head
// is visible without a read cycle and a pop every cycle runs at full rate. A
// push into an otherwise empty FIFO goes straight to the flops and shows one
// cycle later. Flush empties it in one cycle.

`include "lfa_assert.svh"

module lfa_lrx_fifo #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   push_i,
    input  logic [      WIDTH-1:0] push_data_i,
    input  logic                   pop_i,
    output logic                   valid_o,
    output logic [      WIDTH-1:0] data_o,
    output logic [$clog2(DEPTH):0] count_o
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned STAGE = 2;

  logic [AW-1:0] wr_ptr_q;
  logic [AW-1:0] rd_ptr_q;
  logic [AW:0] ram_count_q;
  logic read_pending_q;
  logic [STAGE-1:0][WIDTH-1:0] stage_q;
  logic [1:0] stage_count_q;

  logic [1:0] stage_after_pop;
  logic direct;
  logic ram_write;
  logic ram_read;
  logic arrive;
  logic [WIDTH-1:0] arrive_data;
  logic [WIDTH-1:0] ram_rdata;

  assign stage_after_pop = stage_count_q - 2'(pop_i);
  assign direct = push_i && (ram_count_q == '0) && !read_pending_q && (stage_after_pop < 2'(STAGE));
  assign ram_write = push_i && !direct;
  assign ram_read = (ram_count_q != '0) && ((stage_after_pop + 2'(read_pending_q)) < 2'(STAGE));
  assign arrive = read_pending_q || direct;
  assign arrive_data = read_pending_q ? ram_rdata : push_data_i;

  lfa_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      stage_count_q <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= wr_ptr_q;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      stage_count_q <= '0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + AW'(1);
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + AW'(1);
      end
      if (ram_write != ram_read) begin
        ram_count_q <= ram_count_q + (AW + 1)'(ram_write) - (AW + 1)'(ram_read);
      end
      if (read_pending_q != ram_read) begin
        read_pending_q <= ram_read;
      end
      if (pop_i || arrive) begin
        stage_count_q <= stage_after_pop + 2'(arrive);
      end
    end
  end

  // Staging flops shift on pop, the arrival lands behind the survivors
  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      stage_q[0] <= stage_q[1];
    end
    if (arrive) begin
      stage_q[stage_after_pop[0]] <= arrive_data;
    end
  end

  assign valid_o = stage_count_q != '0;
  assign data_o = stage_q[0];
  assign count_o = ram_count_q + ($clog2(
      DEPTH
  ) + 1)'(read_pending_q) + ($clog2(
      DEPTH
  ) + 1)'(stage_count_q);

  `LFA_ASSERT(a_no_pop_empty, !pop_i || valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_no_push_full, !push_i || (count_o < ($clog2(DEPTH) + 1)'(DEPTH)), clk_i, rst_ni)
  `LFA_ASSERT(a_no_push_on_flush, !(push_i && flush_i), clk_i, rst_ni)
  `LFA_ASSERT(a_stage_bound, stage_count_q <= 2'(STAGE), clk_i, rst_ni)
  `LFA_ASSERT(a_ram_bound, ram_count_q <= (AW + 1)'(DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(a_head_known, !valid_o || !$isunknown(data_o), clk_i, rst_ni)

endmodule
