// Invariants of the rob egress FIFO, which the egress hold proofs rest on

`include "lfa_formal.svh"

module lfa_rob_out_props (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] fifo_rd_q,
    input logic [1:0] fifo_wr_q,
    input logic [2:0] fifo_count_q,
    input logic       pipe_valid_q
);

  localparam int unsigned FIFO_DEPTH = 4;

  `LFA_CHECKER_LIVE

  // The beat in flight from the cell memory always has a FIFO entry waiting for it,
  // and the write pointer runs exactly the count ahead of the read pointer, so the
  // head entry is never overwritten while it is shown
  `LFA_PROVE(p_rob_egress_fifo_room, 32'(fifo_count_q) + 32'(pipe_valid_q) <= FIFO_DEPTH)
  `LFA_PROVE(p_rob_egress_fifo_pointers, fifo_wr_q == fifo_rd_q + fifo_count_q[1:0])
  `LFA_REACH(c_rob_egress_fifo_full, fifo_count_q == 3'(FIFO_DEPTH))

endmodule
