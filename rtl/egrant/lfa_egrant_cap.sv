// Per-source grant rate cap. A grant sets the source's capped bit and queues its node with
// the time the cap ends. Every grant holds for the same time and grants come at most one per
// cycle, so the ends come in queue order and only the head is compared. The queue sits in a
// register file behind a two-entry head buffer that is refilled one read ahead.

`include "lfa_assert.svh"

module lfa_egrant_cap
  import lfa_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  timer_t                 source_cap_i,
    input  logic                   commit_i,
    input  node_t                  commit_node_i,
    output logic   [NUM_NODES-1:0] capped_o
);

  localparam int unsigned TIME_W = TIMER_W + 1;
  localparam int unsigned ENTRY_W = NODE_W + TIME_W;
  localparam int unsigned COUNT_W = $clog2(NUM_NODES + 1);
  localparam int unsigned BUF_DEPTH = 2;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic [NUM_NODES-1:0] capped_q;
  time_t now_q;
  count_t count_q;

  // Head buffer and register file
  node_t [BUF_DEPTH-1:0] buf_node_q;
  time_t [BUF_DEPTH-1:0] buf_ends_q;
  logic [1:0] buf_count_q;
  node_t head_q;
  node_t tail_q;
  count_t ram_count_q;
  logic read_q;
  logic [ENTRY_W-1:0] read_data;

  timer_t hold;
  logic push;
  time_t push_ends;
  node_t read_node;
  time_t read_ends;
  time_t head_left;
  logic pop;
  logic [1:0] room;
  logic push_to_buf;
  logic push_to_ram;
  logic read;
  node_t [BUF_DEPTH-1:0] buf_node_d;
  time_t [BUF_DEPTH-1:0] buf_ends_d;
  logic [1:0] buf_count_d;

  // A cap of 2 or less needs no entry, because the commit cycle itself is masked in the pick
  assign hold = source_cap_i - timer_t'(2);
  assign push = commit_i && source_cap_i > timer_t'(2);
  assign push_ends = now_q + time_t'(hold);

  assign head_left = buf_ends_q[0] - now_q;
  assign pop = (buf_count_q != '0) && (head_left == '0 || head_left[TIME_W-1]);

  lfa_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(ENTRY_W)
  ) u_cap_ram (
      .clk_i  (clk_i),
      .we_i   (push_to_ram),
      .waddr_i(tail_q),
      .wdata_i({commit_node_i, push_ends}),
      .re_i   (read),
      .raddr_i(head_q),
      .rdata_o(read_data)
  );

  assign {read_node, read_ends} = read_data;

  // Head buffer: what is left after a pop, then the read that lands, then a push
  always_comb begin
    buf_node_d  = buf_node_q;
    buf_ends_d  = buf_ends_q;
    buf_count_d = buf_count_q - 2'(pop);
    if (pop) begin
      buf_node_d[0] = buf_node_q[1];
      buf_ends_d[0] = buf_ends_q[1];
    end

    if (read_q) begin
      buf_node_d[buf_count_d[0]] = read_node;
      buf_ends_d[buf_count_d[0]] = read_ends;
      buf_count_d = buf_count_d + 1'b1;
    end

    // A push joins the buffer only when nothing older waits in the register file
    room = 2'(BUF_DEPTH) - buf_count_d;
    push_to_buf = push && (room != '0) && (ram_count_q == '0);
    push_to_ram = push && !push_to_buf;
    if (push_to_buf) begin
      buf_node_d[buf_count_d[0]] = commit_node_i;
      buf_ends_d[buf_count_d[0]] = push_ends;
      buf_count_d = buf_count_d + 1'b1;
    end

    read = (ram_count_q != '0) && (buf_count_d <= 2'd1);
  end

  // Nothing here moves while no cap is pending and nothing is pushed
  logic cap_en;
  logic cap_clk;

  assign cap_en = (count_q != '0) || push || !rst_ni;

  lfa_clk_gate u_cap_gate (
      .clk_i    (clk_i),
      .en_i     (cap_en),
      .test_en_i(1'b0),
      .gclk_o   (cap_clk)
  );

  always_ff @(posedge cap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      capped_q    <= '0;
      now_q       <= '0;
      count_q     <= '0;
      buf_node_q  <= '0;
      buf_ends_q  <= '0;
      buf_count_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      ram_count_q <= '0;
      read_q      <= 1'b0;
    end else begin
      // The clock runs only while a cap is pending
      if (count_q != '0 || push) begin
        now_q <= now_q + 1'b1;
      end
      count_q <= count_q + count_t'(push) - count_t'(pop);

      if (pop) begin
        capped_q[buf_node_q[0]] <= 1'b0;
      end
      if (push) begin
        capped_q[commit_node_i] <= 1'b1;
      end

      buf_node_q  <= buf_node_d;
      buf_ends_q  <= buf_ends_d;
      buf_count_q <= buf_count_d;
      read_q      <= read;
      if (read) begin
        head_q <= head_q + 1'b1;
      end
      if (push_to_ram) begin
        tail_q <= tail_q + 1'b1;
      end
      ram_count_q <= ram_count_q + count_t'(push_to_ram) - count_t'(read);
    end
  end

  assign capped_o = capped_q;

  // verilator lint_off SYNCASYNCNET
  `LFA_ASSERT(a_cap_gate,
              !cap_en |-> !pop && !read && !read_q && !push_to_ram && (buf_count_d == buf_count_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_cap_one_entry, push |-> !capped_q[commit_node_i], clk_i, rst_ni)
  `LFA_ASSERT(a_cap_head_visible, (count_q != '0) |-> buf_count_q != '0, clk_i, rst_ni)
  `LFA_ASSERT(a_cap_count, count_q == count_t'(buf_count_q) + count_t'(read_q) + ram_count_q,
              clk_i, rst_ni)
  `LFA_ASSERT(a_cap_head_capped, (buf_count_q != '0) |-> capped_q[buf_node_q[0]], clk_i, rst_ni)
  `LFA_ASSERT(a_cap_no_overflow, push |-> count_q < count_t'(NUM_NODES), clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET
  `LFA_COVER(c_cap_ram, push_to_ram, clk_i, rst_ni)

endmodule
