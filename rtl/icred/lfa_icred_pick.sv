// Pick stage. It owns the pick word of every VOQ (next sequence number and cells
// dequeued) and runs one operation a cycle: a pick from the scheduler, a credit
// return or a flush. P1 reads the tables and P2 writes the pick word, numbers the
// cell and rewrites the VOQ's avail and credit bitmaps exactly, so the scheduler
// only has to allow for the picks still in P1 and P2.

`include "lfa_assert.svh"

module lfa_icred_pick
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // operations entering P1
    input  logic                       pick_valid_i,
    input  voq_t                       pick_voq_i,
    input  logic                       ret_load_i,
    input  voq_t                       ret_voq_i,
    input  seq_t                       ret_seq_i,
    input  logic                       flush_load_i,
    input  voq_t                       flush_voq_i,
    output logic                       p1_valid_o,
    output pick_op_e                   p1_op_o,
    output voq_t                       p1_voq_o,
    output logic                       p2_valid_o,
    output pick_op_e                   p2_op_o,
    output voq_t                       p2_voq_o,
    // enqueue total
    input  logic                       enq_valid_i,
    input  voq_t                       enq_voq_i,
    input  logic                       enq_we_i,
    input  voq_t                       enq_waddr_i,
    input  total_t                     enq_wdata_i,
    input  logic       [  NUM_VOQ-1:0] enq_zero_i,
    output logic                       enq_re_o,
    output voq_t                       enq_raddr_o,
    input  total_t                     enq_rdata_i,
    // grant edge
    input  logic                       edge_we_i,
    input  voq_t                       edge_waddr_i,
    input  chunk_no_t                  edge_wdata_i,
    input  logic       [  NUM_VOQ-1:0] edge_zero_i,
    output logic                       edge_re_o,
    output voq_t                       edge_raddr_o,
    input  chunk_no_t                  edge_rdata_i,
    input  logic                       grant_cred_we_i,
    input  voq_t                       grant_cred_voq_i,
    input  sat_t                       grant_cred_i,
    // pick word copies of the grant and report stages
    input  logic       [          1:0] word_re_i,
    input  voq_t       [          1:0] word_raddr_i,
    output pick_word_t [          1:0] word_rdata_o,
    output logic                       word_we_o,
    output logic                       moved_o,
    output logic                       returned_o,
    output voq_t                       word_waddr_o,
    output pick_word_t                 word_wdata_o,
    output logic       [  NUM_VOQ-1:0] dseq_zero_o,
    output logic       [  NUM_VOQ-1:0] deq_zero_o,
    // state of the VOQ and its destination
    input  logic       [  NUM_VOQ-1:0] drop_i,
    input  logic       [NUM_NODES-1:0] report_ok_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    // destination-wide change
    input  logic                       ap_valid_i,
    input  node_t                      ap_node_i,
    input  apply_e                     ap_kind_i,
    input  chunk_no_t                  ap_edge_i,
    // bitmaps read by the scheduler
    output sat_t       [  NUM_VOQ-1:0] avail_o,
    output sat_t       [  NUM_VOQ-1:0] cred_o,
    // results of P2
    output logic                       num_valid_o,
    output seq_t                       num_seq_o,
    output logic                       num_used_o,
    output logic                       num_chunk_o,
    output logic                       report_o,
    output voq_t                       report_voq_o,
    output logic                       ret_push_o,
    output vs_msg_t                    ret_msg_o
);

  // P1
  logic p1_valid;
  pick_op_e p1_op;
  voq_t p1_voq;
  seq_t p1_seq;
  logic aux_valid_q;
  pick_op_e aux_op_q;
  voq_t aux_voq_q;
  seq_t aux_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_valid_q <= 1'b0;
      aux_op_q    <= OP_RETURN;
      aux_voq_q   <= '0;
      aux_seq_q   <= '0;
    end else begin
      aux_valid_q <= flush_load_i || ret_load_i;
      if (flush_load_i) begin
        aux_op_q  <= OP_FLUSH;
        aux_voq_q <= flush_voq_i;
      end else if (ret_load_i) begin
        aux_op_q  <= OP_RETURN;
        aux_voq_q <= ret_voq_i;
        aux_seq_q <= ret_seq_i;
      end
    end
  end

  always_comb begin
    p1_valid = pick_valid_i || aux_valid_q;
    p1_op    = aux_valid_q ? aux_op_q : OP_PICK;
    p1_voq   = aux_valid_q ? aux_voq_q : pick_voq_i;
    p1_seq   = aux_seq_q;
  end

  assign p1_valid_o   = p1_valid;
  assign p1_op_o      = p1_op;
  assign p1_voq_o     = p1_voq;
  assign enq_re_o     = p1_valid;
  assign enq_raddr_o  = p1_voq;
  assign edge_re_o    = p1_valid;
  assign edge_raddr_o = p1_voq;

  // Pick word, our own copy first
  logic [2:0] word_re;
  voq_t [2:0] word_raddr;
  pick_word_t [2:0] word_rdata;
  logic word_we;
  pick_word_t word_wdata;

  assign word_re = {word_re_i, p1_valid};
  assign word_raddr = {word_raddr_i, p1_voq};

  lfa_icred_table #(
      .WIDTH  ($bits(pick_word_t)),
      .READERS(3)
  ) u_word (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (word_we),
      .waddr_i(p2_voq_o),
      .wdata_i(word_wdata),
      .re_i   (word_re),
      .raddr_i(word_raddr),
      .rdata_o(word_rdata)
  );

  assign word_rdata_o = word_rdata[2:1];
  assign word_we_o    = word_we;
  assign word_waddr_o = p2_voq_o;
  assign word_wdata_o = word_wdata;

  // P2
  logic p2_valid_q;
  pick_op_e p2_op_q;
  voq_t p2_voq_q;
  seq_t p2_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_op_q    <= OP_PICK;
      p2_voq_q   <= '0;
      p2_seq_q   <= '0;
    end else begin
      p2_valid_q <= p1_valid;
      if (p1_valid) begin
        p2_op_q  <= p1_op;
        p2_voq_q <= p1_voq;
        p2_seq_q <= p1_seq;
      end
    end
  end

  assign p2_valid_o = p2_valid_q;
  assign p2_op_o    = p2_op_q;
  assign p2_voq_o   = p2_voq_q;

  // Values of the VOQ after every write so far, the grant's and enqueue's of this cycle included
  logic [NUM_VOQ-1:0] word_zero_q;
  logic [NUM_VOQ-1:0] seq_zero_q;
  node_t p2_node;
  seq_t dseq_in;
  total_t deq_in;
  total_t enq_in;
  total_t enq_now;
  chunk_no_t edge_in;
  logic enq_same;
  logic drop_pick;

  assign p2_node = voq_node(p2_voq_q);
  assign dseq_in = (word_zero_q[p2_voq_q] || seq_zero_q[p2_voq_q]) ? '0 : word_rdata[0].dseq;
  assign deq_in = word_zero_q[p2_voq_q] ? '0 : word_rdata[0].deq;
  assign enq_in = enq_zero_i[p2_voq_q] ? '0 : enq_rdata_i;
  assign enq_now = (enq_we_i && (enq_waddr_i == p2_voq_q)) ? enq_wdata_i : enq_in;
  assign edge_in = (edge_we_i && (edge_waddr_i == p2_voq_q)) ? edge_wdata_i :
      (edge_zero_i[p2_voq_q] ? '0 : edge_rdata_i);
  assign enq_same = enq_valid_i && (enq_voq_i == p2_voq_q);
  assign drop_pick = drop_i[p2_voq_q];

  // Operation
  seq_t   dseq_out;
  total_t deq_out;
  total_t left;
  logic   ret_go;

  assign ret_go = (p2_op_q == OP_RETURN) && (dseq_in == p2_seq_q) && report_ok_i[p2_node] &&
      (dseq_in[1:0] != 2'd0);

  always_comb begin
    dseq_out = dseq_in;
    deq_out  = deq_in;
    case (p2_op_q)
      OP_PICK: begin
        deq_out = deq_in + total_t'(1);
        if (!drop_pick) begin
          dseq_out = dseq_in + seq_t'(1);
        end
      end
      OP_RETURN: begin
        if (ret_go) begin
          dseq_out = round_up(dseq_in);
        end
      end
      default: begin
        deq_out = enq_in;
      end
    endcase
  end

  assign left = enq_now + total_t'(enq_same) - deq_out;
  assign word_we = p2_valid_q;
  assign word_wdata = '{dseq: dseq_out, deq: deq_out};
  assign moved_o = word_we && (dseq_out != dseq_in);
  assign returned_o = word_we && (p2_op_q == OP_RETURN) && ret_go;

  // Number for the commit
  assign num_valid_o = p2_valid_q && (p2_op_q == OP_PICK);
  assign num_seq_o = dseq_in;
  assign num_used_o = !drop_pick;

  // Queue emptied. A cell after which the sent edge steps into the last granted
  // chunk with cells left is marked, and reported when it is handed to ltx.
  assign report_o = num_valid_o && report_ok_i[p2_node] && (left == '0);
  assign num_chunk_o = num_valid_o && !drop_pick && (left != '0) && (dseq_out[1:0] == 2'd0) &&
      (chunk_no_t'(dseq_out >> 2) == edge_in - chunk_no_t'(1));
  assign report_voq_o = p2_voq_q;

  // Credit return message
  assign ret_push_o = p2_valid_q && ret_go;
  assign ret_msg_o = '{
          peer: p2_node,
          cls: voq_class(p2_voq_q),
          epoch: epoch_i[p2_node],
          sent: dseq_out,
          demand: dseq_out,
          skip: dseq_in,
          restart: 1'b0
      };

  // Bitmaps and zero flags. Later writes win: the grant, then P2 (which has seen
  // the grant's edge), then a destination-wide change.
  sat_t [NUM_VOQ-1:0] avail_q;
  sat_t [NUM_VOQ-1:0] cred_q;
  sat_t [NUM_VOQ-1:0] avail_d;
  sat_t [NUM_VOQ-1:0] cred_d;
  logic [NUM_VOQ-1:0] word_zero_d;
  logic [NUM_VOQ-1:0] seq_zero_d;
  logic map_en;
  logic map_clk;

  always_comb begin
    voq_t v;
    v           = '0;
    avail_d     = avail_q;
    cred_d      = cred_q;
    word_zero_d = word_zero_q;
    seq_zero_d  = seq_zero_q;
    if (enq_valid_i && (avail_q[enq_voq_i] != 2'd3)) begin
      avail_d[enq_voq_i] = avail_q[enq_voq_i] + sat_t'(1);
    end
    if (grant_cred_we_i) begin
      cred_d[grant_cred_voq_i] = grant_cred_i;
    end

    if (p2_valid_q) begin
      avail_d[p2_voq_q]     = saturate(left);
      cred_d[p2_voq_q]      = credit_left(dseq_out, edge_in);
      word_zero_d[p2_voq_q] = 1'b0;
      seq_zero_d[p2_voq_q]  = 1'b0;
    end

    if (ap_valid_i) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        v = voq_of(ap_node_i, class_t'(cls));
        seq_zero_d[v] = 1'b1;
        cred_d[v] = ((ap_kind_i == APPLY_ADOPT) && (cls == 3)) ? credit_left('0, ap_edge_i) : '0;
      end
    end
  end

  assign map_en = enq_valid_i || grant_cred_we_i || p2_valid_q || ap_valid_i || !rst_ni;

  lfa_clk_gate u_map_gate (
      .clk_i    (clk_i),
      .en_i     (map_en),
      .test_en_i(1'b0),
      .gclk_o   (map_clk)
  );

  always_ff @(posedge map_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q     <= '0;
      cred_q      <= '0;
      word_zero_q <= '1;
      seq_zero_q  <= '0;
    end else begin
      avail_q     <= avail_d;
      cred_q      <= cred_d;
      word_zero_q <= word_zero_d;
      seq_zero_q  <= seq_zero_d;
    end
  end

  assign avail_o     = avail_q;
  assign cred_o      = cred_q;
  assign dseq_zero_o = word_zero_q | seq_zero_q;
  assign deq_zero_o  = word_zero_q;

  `LFA_ASSERT(
      a_map_gate,
      !map_en |-> (avail_d == avail_q) && (cred_d == cred_q) && (word_zero_d == word_zero_q) && (seq_zero_d == seq_zero_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_p1_one_source, !(pick_valid_i && aux_valid_q), clk_i, rst_ni)
  `LFA_ASSERT(a_aux_one_source, !(flush_load_i && ret_load_i), clk_i, rst_ni)
  // A pick takes a cell that is there and, unless it is dropped, a number inside the grant
  `LFA_ASSERT(a_pick_has_cell, num_valid_o |-> (enq_in != deq_in), clk_i, rst_ni)
  `LFA_ASSERT(a_pick_in_credit, (num_valid_o && !drop_pick) |-> chunk_lt(chunk_no_t'(dseq_in >> 2),
                                                                         edge_in), clk_i, rst_ni)
  `LFA_ASSERT(a_count_bound, p2_valid_q |-> (left <= total_t'(IBUF_SLOTS)), clk_i, rst_ni)
  // A destination-wide change never meets a pick or a credit return of its destination in P2.
  // A flush may be there, because it neither numbers a cell nor sends a message. It writes the
  // dequeue total, dseq unchanged and avail, and the change's zero flag and cred come after it.
  `LFA_ASSERT(a_apply_quiet_p2,
              (ap_valid_i && p2_valid_q && (p2_op_q != OP_FLUSH)) |-> (p2_node != ap_node_i),
              clk_i, rst_ni)
  `LFA_ASSERT_NEXT(
      a_apply_over_p2,
      ap_valid_i && p2_valid_q && (p2_node == ap_node_i) && !((ap_kind_i == APPLY_ADOPT) && (voq_class(
      p2_voq_q) == 2'd3)), seq_zero_q[$past(p2_voq_q)] && (cred_q[$past(p2_voq_q)] == '0), clk_i,
      rst_ni)
  `LFA_ASSERT(
      a_return_matches,
      (p2_valid_q && (p2_op_q == OP_RETURN) && !seq_zero_q[p2_voq_q]) |-> (dseq_in == p2_seq_q),
      clk_i, rst_ni)
  `LFA_COVER(c_back_to_back, num_valid_o && p1_valid && (p1_op == OP_PICK) && (p1_voq == p2_voq_q),
             clk_i, rst_ni)
  `LFA_COVER(c_grant_meets_pick, num_valid_o && edge_we_i && (edge_waddr_i == p2_voq_q), clk_i,
             rst_ni)
  `LFA_COVER(c_enq_meets_pick, num_valid_o && enq_same && (enq_now == deq_in + total_t'(1)), clk_i,
             rst_ni)
  `LFA_COVER(c_return, ret_push_o, clk_i, rst_ni)
  `LFA_COVER(c_apply_meets_flush,
             ap_valid_i && p2_valid_q && (p2_op_q == OP_FLUSH) && (p2_node == ap_node_i), clk_i,
             rst_ni)

endmodule
