// Loss sweep timer: visits one context per cycle and keeps, per context, the
// cycle at which it was first seen waiting on the same expected cell.
// lfa_rob decides whether a context is waiting; this module says whether it
// has waited for the loss timeout.

`include "lfa_assert.svh"

module lfa_rob_sweep
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic   clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  timer_t loss_timeout_i,
    // context under evaluation this cycle
    output logic   visit_valid_o,
    output ctx_t   visit_ctx_o,
    input  seq_t   visit_e_i,
    input  logic   visit_waiting_i,
    input  logic   visit_marked_i,
    output logic   expired_o,
    // contexts whose record was cleared by a flush
    input  logic   forget_valid_i,
    input  node_t  forget_node_i
);


  localparam int unsigned STAMP_W = $bits(stamp_t);

  ctx_t ptr_q;
  ctx_t visit_ctx_q;
  logic visit_valid_q;
  timer_t now_q;
  logic [NUM_CTX-1:0] stamped_q;
  stamp_t stamp_rd;
  stamp_t stamp_wr;
  logic stamp_we;
  logic same_wait;
  logic [NUM_CTX-1:0] forget_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      visit_ctx_q <= '0;
      visit_valid_q <= 1'b0;
      now_q <= '0;
    end else begin
      ptr_q <= ptr_q + ctx_t'(1);
      visit_ctx_q <= ptr_q;
      visit_valid_q <= 1'b1;
      now_q <= now_q + timer_t'(1);
    end
  end

  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .clk_i  (clk_i),
      .we_i   (stamp_we),
      .waddr_i(visit_ctx_q),
      .wdata_i(stamp_wr),
      .re_i   (1'b1),
      .raddr_i(ptr_q),
      .rdata_o(stamp_rd)
  );

  // Wait bookkeeping
  assign visit_valid_o = visit_valid_q;
  assign visit_ctx_o = visit_ctx_q;
  assign same_wait = visit_valid_q && stamped_q[visit_ctx_q] && (stamp_rd.wait_e == visit_e_i);
  assign expired_o = same_wait && ((now_q - stamp_rd.since) >= loss_timeout_i);

  assign stamp_wr.wait_e = visit_e_i;
  assign stamp_wr.since = now_q;
  assign stamp_we = visit_valid_q && visit_waiting_i && !visit_marked_i && !same_wait;

  always_comb begin
    forget_mask = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      forget_mask[voq_of(forget_node_i, class_t'(c))] = forget_valid_i;
    end
  end

  // A stamp is only trusted after this sweep wrote it, so the RAM needs no initial sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamped_q <= '0;
    end else begin
      for (int k = 0; k < NUM_CTX; k++) begin
        if (forget_mask[k]) begin
          stamped_q[k] <= 1'b0;
        end else if (visit_valid_q && visit_ctx_q == ctx_t'(k)) begin
          stamped_q[k] <= visit_waiting_i && !visit_marked_i;
        end
      end
    end
  end

  `LFA_ASSERT_KNOWN(a_expired_known, expired_o, clk_i, rst_ni)

endmodule
