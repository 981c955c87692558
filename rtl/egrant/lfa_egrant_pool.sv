// Free list of physical egress chunks. Chunks never used since reset are handed out from a
// counter, so the list needs no initialisation. Freed chunks go to a two-entry buffer and,
// when it is full, to a register file, which refills the buffer one read ahead of the takes.
// Chunks are interchangeable, so the order in which they come back does not matter. A second
// pair of flags tells whether more than SPARE chunks are free.

`include "lfa_assert.svh"

module lfa_egrant_pool
  import lfa_pkg::*;
#(
    parameter int unsigned SPARE = 12
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    take_i,
    output pchunk_t pchunk_o,
    input  logic    put_i,
    input  pchunk_t put_pchunk_i,
    output logic    ok_o,
    output logic    spare_ok_o
);

  localparam int unsigned CNT_W = PCHUNK_CNT_W;
  localparam int unsigned BUF_DEPTH = 2;

  typedef logic [CNT_W-1:0] count_t;

  // Chunk counts
  count_t count_q;
  count_t after_take;
  logic one_q;
  logic two_q;
  logic spare_one_q;
  logic spare_two_q;

  // Never-used chunks
  count_t fresh_q;
  logic fresh_left;

  // Buffer and register file of freed chunks
  pchunk_t [BUF_DEPTH-1:0] buf_q;
  logic [1:0] buf_count_q;
  pchunk_t head_q;
  pchunk_t tail_q;
  count_t ram_count_q;
  logic read_q;
  pchunk_t read_data;

  logic buf_take;
  logic [1:0] kept;
  logic [1:0] room;
  logic put_to_buf;
  logic put_to_ram;
  logic read;
  pchunk_t [BUF_DEPTH-1:0] buf_d;
  logic [1:0] buf_count_d;

  assign fresh_left = fresh_q != count_t'(ROB_CHUNKS);
  assign pchunk_o   = fresh_left ? pchunk_t'(fresh_q) : buf_q[0];
  assign buf_take   = take_i && !fresh_left;
  assign after_take = take_i ? count_q - 1'b1 : count_q;

  lfa_ram_1r1w #(
      .DEPTH(ROB_CHUNKS),
      .WIDTH(PCHUNK_W)
  ) u_list_ram (
      .clk_i  (clk_i),
      .we_i   (put_to_ram),
      .waddr_i(tail_q),
      .wdata_i(put_pchunk_i),
      .re_i   (read),
      .raddr_i(head_q),
      .rdata_o(read_data)
  );

  // Buffer update: what is left after a take, then the read that lands, then a put
  always_comb begin
    kept  = buf_count_q - 2'(buf_take);
    buf_d = buf_q;
    if (buf_take) begin
      buf_d[0] = buf_q[1];
    end

    buf_count_d = kept;
    if (read_q) begin
      buf_d[buf_count_d[0]] = read_data;
      buf_count_d = buf_count_d + 1'b1;
    end

    room = 2'(BUF_DEPTH) - buf_count_d;
    put_to_buf = put_i && (room != '0);
    put_to_ram = put_i && !put_to_buf;
    if (put_to_buf) begin
      buf_d[buf_count_d[0]] = put_pchunk_i;
      buf_count_d = buf_count_d + 1'b1;
    end

    // Read ahead while the buffer is sure to have room next cycle. Whenever the register file
    // holds chunks the buffer and the read in flight hold two, so a take never finds it empty.
    read = (ram_count_q != '0) && (buf_count_d <= 2'd1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= count_t'(ROB_CHUNKS);
      one_q       <= 1'b0;
      two_q       <= 1'b0;
      spare_one_q <= 1'b0;
      spare_two_q <= 1'b0;
      fresh_q     <= '0;
      buf_q       <= '0;
      buf_count_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      ram_count_q <= '0;
      read_q      <= 1'b0;
    end else begin
      count_q <= count_q + count_t'(put_i) - count_t'(take_i);
      one_q <= after_take >= count_t'(1);
      two_q <= after_take >= count_t'(2);
      spare_one_q <= 32'(after_take) >= SPARE + 1;
      spare_two_q <= 32'(after_take) >= SPARE + 2;
      if (take_i && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
      buf_q       <= buf_d;
      buf_count_q <= buf_count_d;
      read_q      <= read;
      if (read) begin
        head_q <= head_q + 1'b1;
      end
      if (put_to_ram) begin
        tail_q <= tail_q + 1'b1;
      end
      ram_count_q <= ram_count_q + count_t'(put_to_ram) - count_t'(read);
    end
  end

  // One take may be in flight when a pick reads the flags
  assign ok_o = two_q || (one_q && !take_i);
  assign spare_ok_o = spare_two_q || (spare_one_q && !take_i);

  `LFA_ASSERT(a_pool_no_underflow, take_i |-> count_q != '0, clk_i, rst_ni)
  `LFA_ASSERT(a_pool_no_overflow, put_i |-> (count_q != CNT_W'(ROB_CHUNKS) || take_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_pool_buffer_ready, buf_take |-> buf_count_q != '0, clk_i, rst_ni)
  `LFA_ASSERT(
      a_pool_counts,
      count_q == count_t'(ROB_CHUNKS) - fresh_q + count_t'(buf_count_q) + count_t'(read_q) + ram_count_q,
      clk_i, rst_ni)
  `LFA_ASSERT(a_pool_spare, !spare_ok_o || ok_o, clk_i, rst_ni)
  `LFA_ASSERT(a_pool_buffer_room, buf_count_q <= 2'(BUF_DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(a_pool_read_ahead,
              (ram_count_q != '0) |-> 32'(buf_count_q) + 32'(read_q) >= BUF_DEPTH, clk_i, rst_ni)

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
