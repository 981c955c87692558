// Small flop FIFO with a registered head, whose entries can be marked in place

`include "lfa_assert.svh"

module lfa_icred_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    // bit of an entry that mark_i sets
    parameter int unsigned MARK_BIT = 0,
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
    // entries to mark, head first
    input  logic [DEPTH-1:0]            mark_i,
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

  // Slot of the entry k places behind the head
  function automatic logic [PTR_W-1:0] slot_of(logic [PTR_W-1:0] head, logic [PTR_W:0] k);
    logic [PTR_W:0] pos;
    pos = {1'b0, head} + k;
    if (pos >= (PTR_W + 1)'(DEPTH)) begin
      pos = pos - (PTR_W + 1)'(DEPTH);
    end
    return PTR_W'(pos);
  endfunction

  function automatic logic [PTR_W-1:0] bump(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // The whole FIFO moves only on a push, a pop or a mark
  logic fifo_en;
  logic fifo_clk;

  assign fifo_en = push_i || pop_i || (mark_i != '0) || !rst_ni;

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

  // Marks by slot
  logic [DEPTH-1:0] mark_slot;

  always_comb begin
    mark_slot = '0;
    for (int k = 0; k < DEPTH; k++) begin
      mark_slot[slot_of(rd_ptr_q, (PTR_W+1)'(k))] = mark_i[k];
    end
  end

  always_ff @(posedge fifo_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (mark_slot[slot]) begin
        mem_q[slot][MARK_BIT] <= 1'b1;
      end
    end
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = mem_q[rd_ptr_q];
  assign count_o = count_q;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      entries_o[k] = mem_q[slot_of(rd_ptr_q, (PTR_W+1)'(k))];
      entry_valid_o[k] = CNT_W'(k) < count_q;
    end
  end

  `LFA_ASSERT(a_fifo_overflow, push_i |-> (count_q != CNT_W'(DEPTH)) || pop_i, clk_i, rst_ni)
  `LFA_ASSERT(a_mark_valid, (mark_i & ~entry_valid_o) == '0, clk_i, rst_ni)
  `LFA_ASSERT(a_fifo_underflow, pop_i |-> valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_fifo_head_known, valid_o ? data_o : '0, clk_i, rst_ni)

endmodule
