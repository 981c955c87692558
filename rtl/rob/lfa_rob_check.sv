// Header check of arriving cells and owner of the tables it writes. In P a
// header is matched in the chunk table and its context's E, arrival evidence
// and chunk byte count are read; in H it is checked against the current chunk
// table and slot state and, when accepted, writes its descriptor, evidence and
// byte count. Each table has one writer here and a second copy for its other reader.

`include "lfa_assert.svh"

module lfa_rob_check
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                         clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    // header from the write streams
    input  logic                         pick_valid_i,
    input  ctx_t                         pick_ctx_i,
    input  chunk_no_t                    pick_chunk_i,
    input  logic                         check_valid_i,
    input  rx_cell_t                     check_hdr_i,
    // chunk table and slot states
    input  logic        [ROB_CHUNKS-1:0] ct_valid_i,
    input  ctx_t        [ROB_CHUNKS-1:0] ct_ctx_i,
    input  chunk_no_t   [ROB_CHUNKS-1:0] ct_chunk_i,
    input  slot_state_e [ ROB_SLOTS-1:0] state_i,
    input  logic                         alloc_valid_i,
    input  pchunk_t                      alloc_pchunk_i,
    // flow state
    input  epoch_t      [ NUM_NODES-1:0] peer_epoch_i,
    input  logic        [ NUM_NODES-1:0] peer_sync_i,
    input  logic        [ NUM_NODES-1:0] pend_i,
    // loss sweep mark of this cycle
    input  logic                         mark_i,
    input  rslot_t                       mark_slot_i,
    // E written by the commit stage, and E and evidence cleared by a flush
    input  ctx_write_t                   e_write_i,
    input  logic                         clear_valid_i,
    input  ctx_t                         clear_ctx_i,
    // sweep read of the arrival evidence: context now, value next cycle
    input  ctx_t                         sweep_ctx_i,
    output seq_t                         sweep_evidence_o,
    // release read of a slot descriptor
    input  logic                         desc_re_i,
    input  rslot_t                       desc_slot_i,
    output slot_desc_t                   desc_o,
    // chunk free read of the byte count: chunk now, count next cycle
    input  logic                         used_re_i,
    input  pchunk_t                      used_pchunk_i,
    output used_bytes_t                  used_o,
    // outcome
    output logic                         accept_o,
    output logic                         claim_o,
    output rslot_t                       slot_o,
    output logic                         restart_o,
    output logic                         epoch_bad_o,
    output logic                         oow_o,
    output logic                         no_chunk_o,
    output logic                         late_o,
    output logic                         dup_o
);

  localparam int unsigned DESC_W = $bits(slot_desc_t);
  localparam int unsigned USED_W = $bits(used_bytes_t);

  typedef struct packed {
    logic        valid;
    pchunk_t     pchunk;
    used_bytes_t value;
  } used_write_t;

  cam_t pick_cam;
  cam_t cam_q;
  seq_t e_read;
  seq_t evidence_read;
  seq_t sweep_read;
  used_bytes_t used_read;
  used_bytes_t free_read;
  ctx_write_t e_fwd_q;
  ctx_write_t evidence_fwd_q;
  used_write_t used_fwd_q;
  ctx_t sweep_ctx_q;
  // Reset and a flush set an entry's cleared flag, which makes it read as zero
  // until its writer writes it, so neither table needs initialisation
  logic [NUM_CTX-1:0] evidence_clear_q;
  logic [NUM_CTX-1:0] e_clear_q;
  logic [ROB_CHUNKS-1:0] fresh_q;
  logic free_fresh_q;

  rx_cell_t hdr;
  ctx_t h_ctx;
  rslot_t h_slot;
  slot_state_e h_state;
  logic h_hit;
  logic h_pass;
  seq_t h_e;
  seq_t h_evidence;
  used_bytes_t h_used;
  ctx_write_t evidence_write;
  used_write_t used_write;

  // Stage P
  assign pick_cam = cam_lookup(ct_valid_i, ct_ctx_i, ct_chunk_i, pick_ctx_i, pick_chunk_i);

  always_ff @(posedge clk_i) begin
    if (pick_valid_i) begin
      cam_q <= pick_cam;
    end
  end

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_e (
      .clk_i  (clk_i),
      .we_i   (e_write_i.valid),
      .waddr_i(e_write_i.ctx),
      .wdata_i(e_write_i.value),
      .re_i   (pick_valid_i),
      .raddr_i(pick_ctx_i),
      .rdata_o(e_read)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_evidence (
      .clk_i  (clk_i),
      .we_i   (evidence_write.valid),
      .waddr_i(evidence_write.ctx),
      .wdata_i(evidence_write.value),
      .re_i   (pick_valid_i),
      .raddr_i(pick_ctx_i),
      .rdata_o(evidence_read)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SEQ_W)
  ) u_evidence_sweep (
      .clk_i  (clk_i),
      .we_i   (evidence_write.valid),
      .waddr_i(evidence_write.ctx),
      .wdata_i(evidence_write.value),
      .re_i   (1'b1),
      .raddr_i(sweep_ctx_i),
      .rdata_o(sweep_read)
  );

  lfa_ram_1r1w #(
      .DEPTH(ROB_CHUNKS),
      .WIDTH(USED_W)
  ) u_used (
      .clk_i  (clk_i),
      .we_i   (used_write.valid),
      .waddr_i(used_write.pchunk),
      .wdata_i(used_write.value),
      .re_i   (pick_valid_i),
      .raddr_i(pick_cam.pchunk),
      .rdata_o(used_read)
  );

  lfa_ram_1r1w #(
      .DEPTH(ROB_CHUNKS),
      .WIDTH(USED_W)
  ) u_used_free (
      .clk_i  (clk_i),
      .we_i   (used_write.valid),
      .waddr_i(used_write.pchunk),
      .wdata_i(used_write.value),
      .re_i   (used_re_i),
      .raddr_i(used_pchunk_i),
      .rdata_o(free_read)
  );

  // Stage H: checks in order of precedence; a table change since P counts as a miss
  assign hdr = check_hdr_i;
  assign h_ctx = voq_of(hdr.src, hdr.cls);
  assign h_slot = slot_of(cam_q.pchunk, hdr.seq[1:0]);
  assign h_state = state_i[h_slot];
  assign h_hit = cam_q.hit && ct_valid_i[cam_q.pchunk] && ct_ctx_i[cam_q.pchunk] == h_ctx
      && ct_chunk_i[cam_q.pchunk] == hdr.seq[SEQ_W-1:2];

  // The commit stage may have written E in the cycle of the read
  always_comb begin
    if (e_fwd_q.valid && e_fwd_q.ctx == h_ctx) begin
      h_e = e_fwd_q.value;
    end else if (e_clear_q[h_ctx]) begin
      h_e = '0;
    end else begin
      h_e = e_read;
    end
  end

  always_comb begin
    seq_t offset;
    offset = hdr.seq - h_e;
    restart_o = check_valid_i && (!peer_sync_i[hdr.src] || pend_i[hdr.src]);
    epoch_bad_o = check_valid_i && !restart_o && (hdr.epoch != peer_epoch_i[hdr.src]);
    oow_o = check_valid_i && !restart_o && !epoch_bad_o && (offset >= seq_t'(WINDOW_CELLS));
    no_chunk_o = check_valid_i && !restart_o && !epoch_bad_o && !oow_o && !h_hit;
    h_pass = check_valid_i && !restart_o && !epoch_bad_o && !oow_o && h_hit;
  end

  // A header that would take its slot, before the sweep has its say
  assign claim_o = h_pass && (h_state == SLOT_EMPTY);

  always_comb begin
    late_o = 1'b0;
    dup_o = 1'b0;
    accept_o = 1'b0;
    if (h_pass) begin
      late_o = (h_state == SLOT_LOST) || (mark_i && mark_slot_i == h_slot);
      dup_o = !late_o && (h_state != SLOT_EMPTY);
      accept_o = !late_o && !dup_o;
    end
  end

  assign slot_o = h_slot;

  lfa_ram_1r1w #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk_i  (clk_i),
      .we_i   (accept_o),
      .waddr_i(h_slot),
      .wdata_i({hdr.len_m1, hdr.first, hdr.last, hdr.aborted}),
      .re_i   (desc_re_i),
      .raddr_i(desc_slot_i),
      .rdata_o(desc_o)
  );

  // Evidence and byte count: read-modify-write with the last write forwarded
  always_comb begin
    if (evidence_fwd_q.valid && evidence_fwd_q.ctx == h_ctx) begin
      h_evidence = evidence_fwd_q.value;
    end else if (evidence_clear_q[h_ctx]) begin
      h_evidence = '0;
    end else begin
      h_evidence = evidence_read;
    end
    if (used_fwd_q.valid && used_fwd_q.pchunk == cam_q.pchunk) begin
      h_used = used_fwd_q.value;
    end else if (fresh_q[cam_q.pchunk]) begin
      h_used = '0;
    end else begin
      h_used = used_read;
    end
  end

  assign evidence_write.valid = accept_o;
  assign evidence_write.ctx = h_ctx;
  assign evidence_write.value = seq_max(h_evidence, hdr.seq + seq_t'(1));
  assign used_write.valid = accept_o;
  assign used_write.pchunk = cam_q.pchunk;
  assign used_write.value = h_used + used_bytes_t'(hdr.len_m1) + used_bytes_t'(1);

  // Forwarding registers, clocked while a write is valid or its valid bit has to clear
  logic fwd_clk;

  lfa_clk_gate u_fwd_gate (
      .clk_i(clk_i),
      .en_i     (e_write_i.valid || evidence_write.valid || used_write.valid || e_fwd_q.valid ||
          evidence_fwd_q.valid || used_fwd_q.valid || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o(fwd_clk)
  );

  always_ff @(posedge fwd_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      e_fwd_q <= '0;
      evidence_fwd_q <= '0;
      used_fwd_q <= '0;
    end else begin
      e_fwd_q <= e_write_i;
      evidence_fwd_q <= evidence_write;
      used_fwd_q <= used_write;
    end
  end

  // Clear and fresh flags
  logic [NUM_CTX-1:0] evidence_clear_d;
  logic [NUM_CTX-1:0] e_clear_d;
  logic [ROB_CHUNKS-1:0] fresh_d;
  logic clear_en;
  logic clear_clk;
  logic fresh_en;
  logic fresh_clk;

  always_comb begin
    evidence_clear_d = evidence_clear_q;
    e_clear_d = e_clear_q;
    fresh_d = fresh_q;
    if (evidence_write.valid) begin
      evidence_clear_d[evidence_write.ctx] = 1'b0;
    end
    if (e_write_i.valid) begin
      e_clear_d[e_write_i.ctx] = 1'b0;
    end
    if (clear_valid_i) begin
      evidence_clear_d[clear_ctx_i] = 1'b1;
      e_clear_d[clear_ctx_i] = 1'b1;
    end
    if (used_write.valid) begin
      fresh_d[used_write.pchunk] = 1'b0;
    end
    if (alloc_valid_i) begin
      fresh_d[alloc_pchunk_i] = 1'b1;
    end
  end

  assign clear_en = evidence_write.valid || e_write_i.valid || clear_valid_i || !rst_ni;
  assign fresh_en = used_write.valid || alloc_valid_i || !rst_ni;

  lfa_clk_gate u_clear_gate (
      .clk_i    (clk_i),
      .en_i     (clear_en),
      .test_en_i(1'b0),
      .gclk_o   (clear_clk)
  );

  lfa_clk_gate u_fresh_gate (
      .clk_i    (clk_i),
      .en_i     (fresh_en),
      .test_en_i(1'b0),
      .gclk_o   (fresh_clk)
  );

  always_ff @(posedge clear_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      evidence_clear_q <= '1;
      e_clear_q <= '1;
    end else begin
      evidence_clear_q <= evidence_clear_d;
      e_clear_q <= e_clear_d;
    end
  end

  always_ff @(posedge fresh_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= fresh_d;
    end
  end

  `LFA_ASSERT(a_clear_gate,
              !clear_en |-> (evidence_clear_d == evidence_clear_q) && (e_clear_d == e_clear_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_fresh_gate, !fresh_en |-> fresh_d == fresh_q, clk_i, rst_ni)

  // Reads for the sweep and the chunk free
  always_ff @(posedge clk_i) begin
    sweep_ctx_q <= sweep_ctx_i;
    if (used_re_i) begin
      free_fresh_q <= fresh_q[used_pchunk_i];
    end
  end

  always_comb begin
    if (evidence_fwd_q.valid && evidence_fwd_q.ctx == sweep_ctx_q) begin
      sweep_evidence_o = evidence_fwd_q.value;
    end else if (evidence_clear_q[sweep_ctx_q]) begin
      sweep_evidence_o = '0;
    end else begin
      sweep_evidence_o = sweep_read;
    end
  end

  assign used_o = free_fresh_q ? '0 : free_read;

`ifndef SYNTHESIS
  // Reference copies of the tables, to check that the forwarding gives current values
  seq_t [NUM_CTX-1:0] e_model_q;
  seq_t [NUM_CTX-1:0] evidence_model_q;
  used_bytes_t [ROB_CHUNKS-1:0] used_model_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_model_q <= '0;
      evidence_model_q <= '0;
      used_model_q <= '0;
    end else begin
      if (e_write_i.valid) begin
        e_model_q[e_write_i.ctx] <= e_write_i.value;
      end
      if (clear_valid_i) begin
        e_model_q[clear_ctx_i] <= '0;
      end
      if (evidence_write.valid) begin
        evidence_model_q[evidence_write.ctx] <= evidence_write.value;
      end
      if (clear_valid_i) begin
        evidence_model_q[clear_ctx_i] <= '0;
      end
      if (used_write.valid) begin
        used_model_q[used_write.pchunk] <= used_write.value;
      end
      if (alloc_valid_i) begin
        used_model_q[alloc_pchunk_i] <= '0;
      end
    end
  end

  `LFA_ASSERT(a_e_current, !check_valid_i || h_e == e_model_q[h_ctx], clk_i, rst_ni)
  `LFA_ASSERT(a_e_steps,
              !e_write_i.valid || e_write_i.value == e_model_q[e_write_i.ctx] + seq_t'(1), clk_i,
              rst_ni)
  `LFA_ASSERT(a_evidence_current, !accept_o || h_evidence == evidence_model_q[h_ctx], clk_i, rst_ni)
  `LFA_ASSERT(a_used_current, !accept_o || h_used == used_model_q[cam_q.pchunk], clk_i, rst_ni)
  `LFA_ASSERT(a_sweep_evidence, sweep_evidence_o == evidence_model_q[sweep_ctx_q], clk_i, rst_ni)
`endif

  `LFA_ASSERT(a_clear_no_accept, !(clear_valid_i && accept_o && h_ctx == clear_ctx_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_free_no_accept, !(used_re_i && accept_o && cam_q.pchunk == used_pchunk_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_alloc_no_accept, !(alloc_valid_i && accept_o && cam_q.pchunk == alloc_pchunk_i),
              clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_accept_known, {accept_o, restart_o, epoch_bad_o, oow_o, no_chunk_o}, clk_i,
                    rst_ni)

endmodule
