// Enqueue stage: owns the per-VOQ enqueue total, read on the enqueue pulse and
// written plus one the next cycle

`include "lfa_assert.svh"

module lfa_icred_enq
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                 clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 enq_valid_i,
    input  voq_t                 enq_voq_i,
    // write of this cycle
    output logic                 we_o,
    output voq_t                 waddr_o,
    output total_t               wdata_o,
    output logic   [NUM_VOQ-1:0] zero_o,
    // copies of the pick and report stages
    input  logic   [        1:0] re_i,
    input  voq_t   [        1:0] raddr_i,
    output total_t [        1:0] rdata_o
);

  logic [NUM_VOQ-1:0] zero_q;
  logic e2_valid_q;
  voq_t e2_voq_q;
  logic [2:0] re;
  voq_t [2:0] raddr;
  total_t [2:0] rdata;
  total_t old_total;

  assign re = {re_i, enq_valid_i};
  assign raddr = {raddr_i, enq_voq_i};

  lfa_icred_table #(
      .WIDTH  ($bits(total_t)),
      .READERS(3)
  ) u_total (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_o),
      .waddr_i(waddr_o),
      .wdata_i(wdata_o),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_voq_q   <= '0;
    end else begin
      e2_valid_q <= enq_valid_i;
      if (enq_valid_i) begin
        e2_voq_q <= enq_voq_i;
      end
    end
  end

  // Zero flags
  logic [NUM_VOQ-1:0] zero_d;
  logic zero_en;
  logic zero_clk;

  always_comb begin
    zero_d = zero_q;
    if (e2_valid_q) begin
      zero_d[e2_voq_q] = 1'b0;
    end
  end

  assign zero_en = e2_valid_q || !rst_ni;

  lfa_clk_gate u_zero_gate (
      .clk_i    (clk_i),
      .en_i     (zero_en),
      .test_en_i(1'b0),
      .gclk_o   (zero_clk)
  );

  always_ff @(posedge zero_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '1;
    end else begin
      zero_q <= zero_d;
    end
  end

  // The table returns our own write of the read cycle, so back-to-back enqueues of one VOQ count
  assign old_total = zero_q[e2_voq_q] ? '0 : rdata[0];
  assign we_o = e2_valid_q;
  assign waddr_o = e2_voq_q;
  assign wdata_o = old_total + total_t'(1);
  assign zero_o = zero_q;
  assign rdata_o = rdata[2:1];

  `LFA_ASSERT(a_zero_gate, !zero_en |-> zero_d == zero_q, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_enq_known, enq_valid_i, clk_i, rst_ni)
  `LFA_COVER(c_enq_back_to_back, e2_valid_q && enq_valid_i && (enq_voq_i == e2_voq_q), clk_i,
             rst_ni)

endmodule
