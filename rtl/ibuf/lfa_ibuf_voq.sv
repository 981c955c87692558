// VOQ linked lists of the ingress buffer, with descriptors and flushed chains
//
// Each VOQ keeps head, the head's successor, tail and count in flops, and the
// successor of every queued slot sits in the link RAM. A dequeue takes the
// stored successor as new head and reads the one after it, so the same VOQ can
// be dequeued every cycle. A flush only records the chain, and a walker feeds
// its slots to the free list through the link RAM read port when dequeue
// leaves it idle.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_ibuf_voq
  import lfa_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // enqueue
    input  logic                        enq_valid_i,
    input  voq_t                        enq_voq_i,
    input  cell_desc_t                  enq_desc_i,
    output logic       [   NUM_VOQ-1:0] nonempty_o,
    // dequeue
    input  logic                        deq_valid_i,
    input  voq_t                        deq_voq_i,
    output logic                        deq_valid_o,
    output voq_t                        deq_voq_o,
    output cell_desc_t                  deq_desc_o,
    // flush
    input  logic                        flush_valid_i,
    input  voq_t                        flush_voq_i,
    output logic                        flush_ready_o,
    output logic       [IBUF_CNT_W-1:0] flush_count_o,
    // flushed slots towards the free list
    output logic                        walk_valid_o,
    output islot_t                      walk_slot_o,
    input  logic                        walk_take_i,
    output logic       [IBUF_CNT_W-1:0] flushed_slots_o
);

  localparam int unsigned DESC_W = LEN_W + 3;
  localparam int unsigned CHAIN_DEPTH = 4;
  localparam int unsigned CHAIN_PTR_W = $clog2(CHAIN_DEPTH);

  typedef logic [IBUF_CNT_W-1:0] count_t;
  typedef logic [CHAIN_PTR_W-1:0] chain_ptr_t;

  // VOQ tables
  islot_t     [    NUM_VOQ-1:0] head_q;
  islot_t     [    NUM_VOQ-1:0] head_next_q;
  islot_t     [    NUM_VOQ-1:0] tail_q;
  count_t     [    NUM_VOQ-1:0] count_q;
  logic       [    NUM_VOQ-1:0] nonempty_q;

  // Successor read in flight for one VOQ
  logic                         pend_q;
  voq_t                         pend_voq_q;

  // Link RAM
  logic                         link_we;
  islot_t                       link_waddr;
  logic                         link_re;
  islot_t                       link_raddr;
  islot_t                       link_rdata;

  // Descriptor RAM
  logic       [     DESC_W-1:0] desc_wdata;
  logic       [     DESC_W-1:0] desc_rdata;

  // Operations this cycle
  count_t                       enq_count;
  count_t                       deq_count;
  logic                         same_voq;
  islot_t                       deq_head_next;
  logic                         deq_read;
  logic                         flush_fire;

  // Dequeue pipeline
  logic                         deq_valid_q;
  voq_t                         deq_voq_q;
  islot_t                       deq_slot_q;

  // Flushed chains and walker
  islot_t     [CHAIN_DEPTH-1:0] chain_head_q;
  count_t     [CHAIN_DEPTH-1:0] chain_count_q;
  chain_ptr_t                   chain_rd_q;
  chain_ptr_t                   chain_wr_q;
  logic       [  CHAIN_PTR_W:0] chain_used_q;
  logic                         chain_push;
  logic                         chain_pop;
  logic                         walk_active_q;
  logic                         walk_wait_q;
  islot_t                       walk_head_q;
  count_t                       walk_left_q;
  islot_t                       walk_head;
  logic                         walk_read;

  // Current successor of a head, taking a read that lands this cycle
  function automatic islot_t head_next_of(voq_t voq);
    if (pend_q && (pend_voq_q == voq)) begin
      return link_rdata;
    end
    return head_next_q[voq];
  endfunction

  assign enq_count = count_q[enq_voq_i];
  assign deq_count = count_q[deq_voq_i];
  assign same_voq = enq_valid_i && deq_valid_i && (enq_voq_i == deq_voq_i);
  assign deq_head_next = head_next_of(deq_voq_i);
  assign deq_read = deq_valid_i && (deq_count > count_t'(2));

  // Flush
  assign flush_ready_o = (chain_used_q != (CHAIN_PTR_W + 1)'(CHAIN_DEPTH)) &&
      !(enq_valid_i && (enq_voq_i == flush_voq_i));
  assign flush_fire = flush_valid_i && flush_ready_o;
  assign flush_count_o = count_q[flush_voq_i];
  assign chain_push = flush_fire && (flush_count_o != '0);

  // VOQ tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      head_next_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      nonempty_q <= '0;
      pend_q <= 1'b0;
      pend_voq_q <= '0;
    end else begin
      // successor read lands; an enqueue below may override it
      if (pend_q) begin
        head_next_q[pend_voq_q] <= link_rdata;
      end

      if (deq_valid_i) begin
        if (deq_count >= count_t'(2)) begin
          head_q[deq_voq_i] <= deq_head_next;
        end
        if (!same_voq) begin
          count_q[deq_voq_i] <= deq_count - 1'b1;
          if (deq_count == count_t'(1)) begin
            nonempty_q[deq_voq_i] <= 1'b0;
          end
        end
      end

      if (enq_valid_i) begin
        tail_q[enq_voq_i] <= enq_desc_i.slot;
        nonempty_q[enq_voq_i] <= 1'b1;
        if (!same_voq) begin
          count_q[enq_voq_i] <= enq_count + 1'b1;
        end
        if (enq_count == '0 || (same_voq && enq_count == count_t'(1))) begin
          head_q[enq_voq_i] <= enq_desc_i.slot;
        end else if (enq_count == count_t'(1) || (same_voq && enq_count == count_t'(2))) begin
          head_next_q[enq_voq_i] <= enq_desc_i.slot;
        end
      end

      if (flush_fire) begin
        count_q[flush_voq_i] <= '0;
        nonempty_q[flush_voq_i] <= 1'b0;
      end

      pend_q <= deq_read;
      if (deq_read) begin
        pend_voq_q <= deq_voq_i;
      end
    end
  end

  assign nonempty_o = nonempty_q;

  // Link RAM: the tail of a non-empty VOQ learns its successor at enqueue
  assign link_we = enq_valid_i && (enq_count != '0);
  assign link_waddr = tail_q[enq_voq_i];
  assign link_re = deq_read || walk_read;
  assign link_raddr = deq_read ? deq_head_next : walk_head;

  lfa_ram_1r1w #(
      .DEPTH(IBUF_SLOTS),
      .WIDTH(IBUF_SLOT_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(enq_desc_i.slot),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(link_rdata)
  );

  // Descriptor RAM
  assign desc_wdata = {enq_desc_i.len_m1, enq_desc_i.first, enq_desc_i.last, enq_desc_i.aborted};

  lfa_ram_1r1w #(
      .DEPTH(IBUF_SLOTS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .we_i   (enq_valid_i),
      .waddr_i(enq_desc_i.slot),
      .wdata_i(desc_wdata),
      .re_i   (deq_valid_i),
      .raddr_i(head_q[deq_voq_i]),
      .rdata_o(desc_rdata)
  );

  // Dequeue answer two cycles after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_valid_q <= 1'b0;
      deq_voq_q   <= '0;
      deq_slot_q  <= '0;
      deq_valid_o <= 1'b0;
      deq_voq_o   <= '0;
      deq_desc_o  <= '0;
    end else begin
      deq_valid_q <= deq_valid_i;
      if (deq_valid_i) begin
        deq_voq_q  <= deq_voq_i;
        deq_slot_q <= head_q[deq_voq_i];
      end
      deq_valid_o <= deq_valid_q;
      if (deq_valid_q) begin
        deq_voq_o <= deq_voq_q;
        deq_desc_o <= '{
            slot: deq_slot_q,
            len_m1: desc_rdata[DESC_W-1-:LEN_W],
            first: desc_rdata[2],
            last: desc_rdata[1],
            aborted: desc_rdata[0]
        };
      end
    end
  end

  // Flushed chains
  assign chain_pop = !walk_active_q && (chain_used_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_head_q <= '0;
      chain_count_q <= '0;
      chain_rd_q <= '0;
      chain_wr_q <= '0;
      chain_used_q <= '0;
    end else begin
      if (chain_push) begin
        chain_head_q[chain_wr_q] <= head_q[flush_voq_i];
        chain_count_q[chain_wr_q] <= flush_count_o;
        chain_wr_q <= chain_wr_q + 1'b1;
      end
      if (chain_pop) begin
        chain_rd_q <= chain_rd_q + 1'b1;
      end
      chain_used_q <= chain_used_q + (CHAIN_PTR_W + 1)'(chain_push) - (CHAIN_PTR_W + 1)'(chain_pop);
    end
  end

  // Walker: one slot per cycle while the link RAM read port is free
  assign walk_head = walk_wait_q ? link_rdata : walk_head_q;
  assign walk_valid_o = walk_active_q && (walk_left_q == count_t'(1) || !deq_read);
  assign walk_slot_o = walk_head;
  assign walk_read = walk_take_i && (walk_left_q != count_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_wait_q   <= 1'b0;
      walk_head_q   <= '0;
      walk_left_q   <= '0;
    end else if (chain_pop) begin
      walk_active_q <= 1'b1;
      walk_wait_q   <= 1'b0;
      walk_head_q   <= chain_head_q[chain_rd_q];
      walk_left_q   <= chain_count_q[chain_rd_q];
    end else if (walk_take_i) begin
      walk_active_q <= walk_left_q != count_t'(1);
      walk_wait_q   <= walk_read;
      walk_left_q   <= walk_left_q - 1'b1;
    end else if (walk_wait_q) begin
      walk_wait_q <= 1'b0;
      walk_head_q <= link_rdata;
    end
  end

  // Slots waiting on the flush path, for the conservation check
  always_comb begin
    flushed_slots_o = walk_active_q ? walk_left_q : '0;
    for (int idx = 0; idx < CHAIN_DEPTH; idx++) begin
      if (chain_ptr_t'(idx - int'(chain_rd_q)) < chain_ptr_t'(chain_used_q) ||
          chain_used_q == (CHAIN_PTR_W + 1)'(CHAIN_DEPTH)) begin
        flushed_slots_o = flushed_slots_o + chain_count_q[idx];
      end
    end
  end

  // Assertions
  `LFA_ASSERT_HANDSHAKE(flush, flush_valid_i, flush_ready_o, flush_voq_i, clk_i, rst_ni)
  `LFA_ASSERT(deq_nonempty, deq_valid_i |-> deq_count != '0, clk_i, rst_ni)
  `LFA_ASSERT(deq_not_flushed, deq_valid_i && flush_valid_i |-> deq_voq_i != flush_voq_i, clk_i,
              rst_ni)
  `LFA_ASSERT(enq_no_overflow, enq_valid_i |-> enq_count < count_t'(IBUF_SLOTS), clk_i, rst_ni)
  `LFA_ASSERT(nonempty_matches, nonempty_q[deq_voq_i] == (count_q[deq_voq_i] != '0), clk_i, rst_ni)
  `LFA_ASSERT(chain_no_overflow, chain_push |-> chain_used_q < (CHAIN_PTR_W + 1)'(CHAIN_DEPTH),
              clk_i, rst_ni)
  `LFA_ASSERT(walk_take_offered, walk_take_i |-> walk_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(walk_left_positive, walk_active_q |-> walk_left_q != '0, clk_i, rst_ni)
  `LFA_ASSERT(one_link_reader, !(deq_read && walk_read), clk_i, rst_ni)
  `LFA_ASSERT(enq_tail_not_read, link_we && deq_read |-> link_waddr != link_raddr, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(deq_valid_known, deq_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(deq_desc_known, deq_valid_o |-> !$isunknown(deq_desc_o), clk_i, rst_ni)
  `LFA_COVER(enq_deq_same, same_voq, clk_i, rst_ni)
  `LFA_COVER(deq_back_to_back, deq_valid_i && pend_q && pend_voq_q == deq_voq_i, clk_i, rst_ni)
  `LFA_COVER(walk_step, walk_take_i && walk_wait_q, clk_i, rst_ni)

endmodule
