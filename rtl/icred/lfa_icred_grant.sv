// Grant stage. It owns the grant edge of every VOQ and takes one GRANT at a time
// from lrx. The edge and the VOQ's next number are read when the GRANT loads, so
// a normal grant is decided in the next cycle and rewrites the VOQ's credit
// bitmap entry. RESTART and RESTART_ACK wait until the destination has drained.

`include "lfa_assert.svh"

module lfa_icred_grant
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  timer_t                     guard_time_i,
    input  now_t                       now_i,
    input  logic                       enable_i,
    input  logic                       holdoff_done_i,
    // GRANT from lrx
    input  logic                       grant_valid_i,
    output logic                       grant_ready_o,
    input  grant_msg_t                 grant_i,
    // destinations
    input  logic       [NUM_NODES-1:0] peer_en_i,
    input  logic       [NUM_NODES-1:0] sync_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    input  logic       [NUM_NODES-1:0] guard_on_i,
    input  now_t       [NUM_NODES-1:0] gstamp_i,
    input  logic       [NUM_NODES-1:0] drained_i,
    // pick word copy
    output logic                       word_re_o,
    output voq_t                       word_raddr_o,
    input  seq_t                       dseq_rdata_i,
    input  logic                       word_we_i,
    input  voq_t                       word_waddr_i,
    input  seq_t                       dseq_wdata_i,
    input  logic       [  NUM_VOQ-1:0] dseq_zero_i,
    // pick stage
    input  logic                       p2_valid_i,
    input  voq_t                       p2_voq_i,
    input  sat_t       [  NUM_VOQ-1:0] avail_i,
    // destination-wide change
    input  logic                       ap_valid_i,
    input  node_t                      ap_node_i,
    input  apply_e                     ap_kind_i,
    // edge table, with the copy of the pick stage
    output logic                       edge_we_o,
    output voq_t                       edge_waddr_o,
    output chunk_no_t                  edge_wdata_o,
    output logic       [  NUM_VOQ-1:0] edge_zero_o,
    input  logic                       edge_re_i,
    input  voq_t                       edge_raddr_i,
    output chunk_no_t                  edge_rdata_o,
    // decisions
    output node_t                      node_o,
    output epoch_t                     epoch_o,
    output chunk_no_t                  edge_o,
    output voq_t                       voq_o,
    output logic                       cred_we_o,
    output sat_t                       cred_o,
    output logic                       last_chunk_o,
    output seq_t                       last_seq_o,
    output logic                       heard_o,
    output logic                       kill_o,
    output logic                       apply_o,
    output logic                       adopt_o,
    output logic                       adopt_return_o
);

  logic grant_valid_q;
  grant_msg_t grant_q;
  node_t g_node;
  voq_t g_voq;
  logic g_peer_ok;
  logic g_is_ack;
  logic g_is_restart;
  timer_t g_window;
  logic g_in_guard;
  logic g_ack_new;
  logic g_restart_new;
  logic g_needs_apply;
  logic g_normal;
  logic g_apply;
  logic g_take;
  logic g_done;
  logic g_adopt;
  chunk_no_t g_edge;
  seq_t g_dseq;
  logic [1:0] edge_re;
  voq_t [1:0] edge_raddr;
  chunk_no_t [1:0] edge_rdata;
  logic [NUM_VOQ-1:0] edge_zero_q;

  assign g_node = grant_q.peer;
  assign g_voq = voq_of(grant_q.peer, grant_q.cls);
  assign g_peer_ok = enable_i && peer_en_i[g_node];
  assign g_is_ack = grant_q.restart_ack;
  assign g_is_restart = grant_q.restart && !grant_q.restart_ack;
  // The window is the smaller of our guard time and the one the destination sends
  assign g_window = guard_window(guard_time_i, grant_guard(grant_q));
  assign g_in_guard = guard_on_i[g_node] && ((now_i - gstamp_i[g_node]) < now_t'(g_window));
  // A synchronised source takes no answer at all, and a restarting one only a new epoch,
  // because a repeated answer from an earlier restart may still be in flight.
  assign g_ack_new = g_is_ack && holdoff_done_i && !sync_i[g_node] &&
      (grant_q.epoch != epoch_i[g_node]);
  assign g_restart_new = g_is_restart && !g_in_guard;
  assign g_needs_apply = grant_valid_q && g_peer_ok && (g_ack_new || g_restart_new);

  // Edge and next number of the VOQ, read when the GRANT was loaded or in the last wait
  assign g_edge = edge_zero_q[g_voq] ? '0 : edge_rdata[0];
  assign g_dseq = (word_we_i && (word_waddr_i == g_voq)) ? dseq_wdata_i :
      (dseq_zero_i[g_voq] ? '0 : dseq_rdata_i);
  assign g_normal = g_peer_ok && !g_is_ack && !grant_q.restart && sync_i[g_node] &&
      (grant_q.epoch == epoch_i[g_node]) && chunk_lt(
      g_edge, grant_q.grant_edge
  );
  assign g_take = grant_valid_q && g_normal;

  // The destination holds our sent edge, whether or not the grant edge is new
  assign heard_o = grant_valid_q && g_peer_ok && !g_is_ack && !grant_q.restart &&
      sync_i[g_node] && (grant_q.epoch == epoch_i[g_node]) && (grant_q.sent_edge == g_dseq);

  // The new edge makes the sent edge's chunk the last granted one while cells wait;
  // when P2 numbers a cell of the VOQ in this cycle it checks that itself
  assign last_chunk_o = g_take && !(p2_valid_i && (p2_voq_i == g_voq)) && (chunk_no_t'(
      g_dseq >> 2
  ) == grant_q.grant_edge - chunk_no_t'(1)) && (avail_i[g_voq] != '0);
  assign last_seq_o = g_dseq - seq_t'(1);

  // Restart and adopt first stop the destination, then wait for its cells in flight
  assign kill_o = g_needs_apply && sync_i[g_node];
  assign g_apply = g_needs_apply && !sync_i[g_node] && drained_i[g_node];
  assign g_done = grant_valid_q && (g_needs_apply ? g_apply : (g_normal ? g_take : 1'b1));
  assign grant_ready_o = !grant_valid_q || g_done;
  assign g_adopt = g_apply && g_ack_new;

  logic load_clk;

  lfa_clk_gate u_load_gate (
      .clk_i    (clk_i),
      .en_i     ((grant_ready_o && grant_valid_i) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (load_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
    end else if (grant_ready_o) begin
      grant_valid_q <= grant_valid_i;
    end
  end

  always_ff @(posedge load_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_i;
    end
  end

  assign node_o = g_node;
  assign epoch_o = grant_q.epoch;
  assign edge_o = grant_q.grant_edge;
  assign voq_o = g_voq;
  assign cred_we_o = g_take;
  assign cred_o = credit_left(g_dseq, grant_q.grant_edge);
  assign apply_o = g_apply;
  assign adopt_o = g_adopt;
  // An answer with sent_edge 0 comes from a destination without standing credit
  assign adopt_return_o = grant_q.sent_edge == '0;

  // Our copy is read for the GRANT that loads, or again while it waits
  voq_t read_voq;

  assign read_voq = grant_ready_o ? voq_of(grant_i.peer, grant_i.cls) : g_voq;
  assign edge_re = {edge_re_i, grant_ready_o ? grant_valid_i : 1'b1};
  assign edge_raddr = {edge_raddr_i, read_voq};
  assign word_re_o = edge_re[0];
  assign word_raddr_o = read_voq;
  assign edge_we_o = g_take || g_adopt;
  assign edge_waddr_o = g_adopt ? voq_of(g_node, 2'd3) : g_voq;
  assign edge_wdata_o = grant_q.grant_edge;
  assign edge_rdata_o = edge_rdata[1];

  lfa_icred_table #(
      .WIDTH  (CHUNK_NO_W),
      .READERS(2)
  ) u_edge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (edge_we_o),
      .waddr_i(edge_waddr_o),
      .wdata_i(edge_wdata_o),
      .re_i   (edge_re),
      .raddr_i(edge_raddr),
      .rdata_o(edge_rdata)
  );

  // Edges read as zero after a restart or disable until the next grant writes them
  logic [NUM_VOQ-1:0] edge_zero_d;
  logic zero_en;
  logic zero_clk;

  always_comb begin
    edge_zero_d = edge_zero_q;
    if (edge_we_o) begin
      edge_zero_d[edge_waddr_o] = 1'b0;
    end
    if (ap_valid_i) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (!((ap_kind_i == APPLY_ADOPT) && (cls == 3))) begin
          edge_zero_d[voq_of(ap_node_i, class_t'(cls))] = 1'b1;
        end
      end
    end
  end

  assign zero_en = edge_we_o || ap_valid_i || !rst_ni;

  lfa_clk_gate u_zero_gate (
      .clk_i    (clk_i),
      .en_i     (zero_en),
      .test_en_i(1'b0),
      .gclk_o   (zero_clk)
  );

  always_ff @(posedge zero_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_zero_q <= '1;
    end else begin
      edge_zero_q <= edge_zero_d;
    end
  end

  assign edge_zero_o = edge_zero_q;

  `LFA_ASSERT(a_zero_gate, !zero_en |-> edge_zero_d == edge_zero_q, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_grant_ready_known, grant_ready_o, clk_i, rst_ni)
  // Only the adopt's own class-3 edge is written while a destination's flags are set
  `LFA_ASSERT(a_zero_no_write, (ap_valid_i && edge_we_o && (voq_node(edge_waddr_o
                               ) == ap_node_i)) |-> (g_adopt && (edge_waddr_o == voq_of(ap_node_i,
                                                                                        2'd3))),
              clk_i, rst_ni)
  `LFA_ASSERT(a_grant_edge_moves, g_take |-> chunk_lt(g_edge, edge_wdata_o), clk_i, rst_ni)
  `LFA_COVER(c_grant_then_restart, g_needs_apply && $past(g_take) && ($past(g_node) == g_node),
             clk_i, rst_ni)
  `LFA_COVER(c_restart_then_grant, g_take && $past(g_apply) && ($past(g_node) == g_node), clk_i,
             rst_ni)

endmodule
