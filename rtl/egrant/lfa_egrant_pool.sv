// Free list of physical egress chunks, full at reset

`include "lfa_assert.svh"

module lfa_egrant_pool
  import lfa_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    take_i,
    output pchunk_t pchunk_o,
    input  logic    put_i,
    input  pchunk_t put_pchunk_i,
    output logic    ok_o
);

  localparam int unsigned CNT_W = PCHUNK_CNT_W;

  pchunk_t [ROB_CHUNKS-1:0] list_q;
  pchunk_t head_q;
  pchunk_t tail_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] after_take;
  logic one_q;
  logic two_q;

  assign pchunk_o   = list_q[head_q];
  assign after_take = take_i ? count_q - 1'b1 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ROB_CHUNKS; i++) begin
        list_q[i] <= pchunk_t'(i);
      end
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= CNT_W'(ROB_CHUNKS);
      one_q   <= 1'b0;
      two_q   <= 1'b0;
    end else begin
      if (take_i) begin
        head_q <= head_q + 1'b1;
      end
      if (put_i) begin
        list_q[tail_q] <= put_pchunk_i;
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(put_i) - CNT_W'(take_i);
      one_q   <= after_take >= CNT_W'(1);
      two_q   <= after_take >= CNT_W'(2);
    end
  end

  // One take may be in flight when a pick reads the flags
  assign ok_o = two_q || (one_q && !take_i);

  `LFA_ASSERT(a_pool_no_underflow, take_i |-> count_q != '0, clk_i, rst_ni)
  `LFA_ASSERT(a_pool_no_overflow, put_i |-> (count_q != CNT_W'(ROB_CHUNKS) || take_i), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  logic [ROB_CHUNKS-1:0] out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (take_i) begin
        out_q[pchunk_o] <= 1'b1;
      end
      if (put_i) begin
        out_q[put_pchunk_i] <= 1'b0;
      end
    end
  end

  `LFA_ASSERT(a_pool_take_free_chunk, take_i |-> !out_q[pchunk_o], clk_i, rst_ni)
  `LFA_ASSERT(a_pool_put_granted_chunk, put_i |-> out_q[put_pchunk_i], clk_i, rst_ni)
`endif

endmodule
