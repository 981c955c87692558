// Small flop FIFO with a registered head

`include "lfa_assert.svh"

module lfa_icred_fifo #(
    parameter  int unsigned DEPTH = 4,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        push_i,
    input  logic [WIDTH-1:0]            data_i,
    input  logic                        pop_i,
    output logic                        valid_o,
    output logic [WIDTH-1:0]            data_o,
    output logic [CNT_W-1:0]            count_o,
    // every entry, head first, and which of them hold data
    output logic [DEPTH-1:0][WIDTH-1:0] entries_o,
    output logic [DEPTH-1:0]            entry_valid_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] bump(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // The whole FIFO moves only on a push or a pop
  logic fifo_en;
  logic fifo_clk;

  assign fifo_en = push_i || pop_i || !rst_ni;

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (fifo_en),
      .test_en_i(1'b0),
      .gclk_o   (fifo_clk)
  );

  always_ff @(posedge fifo_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= bump(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= bump(rd_ptr_q);
      end
      count_q <= count_q + CNT_W'(push_i) - CNT_W'(pop_i);
    end
  end

  always_ff @(posedge fifo_clk) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = mem_q[rd_ptr_q];
  assign count_o = count_q;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      logic [PTR_W:0] pos;
      pos = {1'b0, rd_ptr_q} + (PTR_W + 1)'(k);
      if (pos >= (PTR_W + 1)'(DEPTH)) begin
        pos = pos - (PTR_W + 1)'(DEPTH);
      end
      entries_o[k] = mem_q[PTR_W'(pos)];
      entry_valid_o[k] = CNT_W'(k) < count_q;
    end
  end

  `LFA_ASSERT(a_fifo_overflow, push_i |-> (count_q != CNT_W'(DEPTH)) || pop_i, clk_i, rst_ni)
  `LFA_ASSERT(a_fifo_underflow, pop_i |-> valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_fifo_head_known, valid_o ? data_o : '0, clk_i, rst_ni)

endmodule
