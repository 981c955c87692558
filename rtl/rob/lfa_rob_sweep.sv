// Loss sweep: visits one physical chunk per cycle. In V0 it reads the chunk's
// stamp and asks for the evidence of the context in the chunk table; in V1 the
// chunk's bit in the expected-slot map gives E of that context, and the slot is
// marked lost once the context has waited on evidence for the loss timeout.

`include "lfa_assert.svh"

module lfa_rob_sweep
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                         clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  timer_t                       loss_timeout_i,
    input  logic        [ROB_CHUNKS-1:0] ct_valid_i,
    input  ctx_t        [ROB_CHUNKS-1:0] ct_ctx_i,
    input  chunk_no_t   [ROB_CHUNKS-1:0] ct_chunk_i,
    input  slot_state_e [ ROB_SLOTS-1:0] state_i,
    input  logic        [ ROB_SLOTS-1:0] expect_i,
    input  logic        [ NUM_NODES-1:0] pend_i,
    input  logic                         alloc_valid_i,
    input  pchunk_t                      alloc_pchunk_i,
    // evidence of the context read in V0, valid in V1
    output ctx_t                         read_ctx_o,
    input  seq_t                         arrival_edge_i,
    input  seq_t                         sent_edge_i,
    // slots returned this cycle
    input  logic        [           3:0] ret_i,
    input  pchunk_t                      ret_pchunk_i,
    // visit in V1
    output logic                         visit_valid_o,
    output ctx_t                         visit_ctx_o,
    output seq_t                         visit_e_o,
    output rslot_t                       visit_slot_o,
    output logic                         mark_o
);

  localparam int unsigned STAMP_W = $bits(stamp_t);

  pchunk_t ptr_q;
  pchunk_t v1_pchunk_q;
  ctx_t v1_ctx_q;
  logic v1_valid_q;
  timer_t now_q;
  logic [ROB_CHUNKS-1:0] stamped_q;
  stamp_t stamp_rd;
  stamp_t stamp_wr;
  logic stamp_we;

  logic [SLOTS_PER_CHUNK-1:0] bits;
  logic [1:0] index;
  logic live;
  logic evidence;
  logic waiting;
  logic same_wait;
  logic expired;

  // V0
  assign read_ctx_o = ct_ctx_i[ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      v1_pchunk_q <= '0;
      v1_ctx_q <= '0;
      v1_valid_q <= 1'b0;
      now_q <= '0;
    end else begin
      ptr_q <= ptr_q + pchunk_t'(1);
      v1_pchunk_q <= ptr_q;
      v1_ctx_q <= ct_ctx_i[ptr_q];
      v1_valid_q <= 1'b1;
      now_q <= now_q + timer_t'(1);
    end
  end

  lfa_ram_1r1w #(
      .DEPTH(ROB_CHUNKS),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .clk_i  (clk_i),
      .we_i   (stamp_we),
      .waddr_i(v1_pchunk_q),
      .wdata_i(stamp_wr),
      .re_i   (1'b1),
      .raddr_i(ptr_q),
      .rdata_o(stamp_rd)
  );

  // V1: the context must still hold the chunk it was read for
  assign bits = chunk_bits(expect_i, v1_pchunk_q);
  assign index = expect_index(bits);
  assign live = v1_valid_q && ct_valid_i[v1_pchunk_q] && ct_ctx_i[v1_pchunk_q] == v1_ctx_q
      && (|bits) && !pend_i[voq_node(
      v1_ctx_q
  )];

  assign visit_valid_o = live;
  assign visit_ctx_o = v1_ctx_q;
  assign visit_e_o = {ct_chunk_i[v1_pchunk_q], index};
  assign visit_slot_o = slot_of(v1_pchunk_q, index);

  // Waiting on evidence: the expected slot is empty and a later cell was sent
  assign evidence = seq_lt(visit_e_o, arrival_edge_i) || seq_lt(visit_e_o, sent_edge_i);
  assign waiting = live && state_i[visit_slot_o] == SLOT_EMPTY && evidence;
  assign same_wait = stamped_q[v1_pchunk_q] && (stamp_rd.wait_index == index);
  assign expired = same_wait && ((now_q - stamp_rd.since) >= loss_timeout_i);

  // A slot returned in the same cycle was never sent, so the return wins over the loss
  assign mark_o = waiting && expired && !(ret_i[index] && ret_pchunk_i == v1_pchunk_q);

  assign stamp_wr.wait_index = index;
  assign stamp_wr.since = now_q;
  assign stamp_we = waiting && !mark_o && !same_wait;

  // A stamp is only trusted after this sweep wrote it, and a grant forgets it
  // The sweep rewrites one flag a cycle, so the gate opens only when that flag changes
  logic [ROB_CHUNKS-1:0] stamped_d;
  logic stamped_en;
  logic stamped_clk;

  always_comb begin
    stamped_d = stamped_q;
    if (v1_valid_q) begin
      stamped_d[v1_pchunk_q] = waiting && !mark_o;
    end
    if (alloc_valid_i) begin
      stamped_d[alloc_pchunk_i] = 1'b0;
    end
  end

  assign stamped_en = (v1_valid_q && (stamped_q[v1_pchunk_q] != (waiting && !mark_o))) ||
      alloc_valid_i || !rst_ni;

  lfa_clk_gate u_stamped_gate (
      .clk_i    (clk_i),
      .en_i     (stamped_en),
      .test_en_i(1'b0),
      .gclk_o   (stamped_clk)
  );

  always_ff @(posedge stamped_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stamped_q <= '0;
    end else begin
      stamped_q <= stamped_d;
    end
  end

  `LFA_ASSERT(a_stamped_gate, !stamped_en |-> stamped_d == stamped_q, clk_i, rst_ni)

  `LFA_ASSERT(a_one_expected, $onehot0(bits), clk_i, rst_ni)
  `LFA_ASSERT(a_stamp_ports, !v1_valid_q || ptr_q != v1_pchunk_q, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_mark_known, mark_o, clk_i, rst_ni)

endmodule
