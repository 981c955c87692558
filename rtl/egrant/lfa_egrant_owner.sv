// Chunks held by the egress owner of each class, cached in registers while it owns the
// class. A new owner's count is fetched from a copy of the held table, one class per cycle,
// and the account writes of the owner's context keep it current afterwards. Until the fetch
// lands the count reads as zero, which only holds the other contexts of the class back.

`include "lfa_assert.svh"

module lfa_egrant_owner
  import lfa_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic  [ NUM_CLASSES-1:0]                   owner_valid_i,
    input  node_t [ NUM_CLASSES-1:0]                   owner_node_i,
    input  logic  [ NUM_CLASSES-1:0]                   owner_changed_i,
    input  logic  [     NUM_CTX-1:0]                   grant_known_i,
    // held count written by the account stage, now and one cycle ago
    input  logic                                       acct_we_i,
    input  ctx_t                                       acct_ctx_i,
    input  logic  [PCHUNK_CNT_W-1:0]                   acct_held_i,
    input  logic                                       acct_wr_valid_i,
    input  ctx_t                                       acct_wr_ctx_i,
    input  logic  [PCHUNK_CNT_W-1:0]                   acct_wr_held_i,
    output logic  [ NUM_CLASSES-1:0][PCHUNK_CNT_W-1:0] owner_held_o,
    output logic  [ NUM_CLASSES-1:0]                   owner_fresh_o
);

  typedef logic [PCHUNK_CNT_W-1:0] held_t;

  ctx_t [NUM_CLASSES-1:0] owner_ctx;
  logic [NUM_CLASSES-1:0] fresh;
  logic [NUM_CLASSES-1:0] need;
  logic fetch_go;
  logic [1:0] fetch_class;
  held_t held_rdata;
  held_t fetched;

  logic [NUM_CLASSES-1:0] fresh_q;
  held_t [NUM_CLASSES-1:0] held_q;
  logic fetch_valid_q;
  logic [1:0] fetch_class_q;
  ctx_t fetch_ctx_q;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_ctx[c] = voq_of(owner_node_i[c], class_t'(c));
      fresh[c] = fresh_q[c] && owner_valid_i[c] && !owner_changed_i[c];
      need[c] = owner_valid_i[c] && !fresh[c] && !(fetch_valid_q && fetch_class_q == 2'(c));
    end
    fetch_go = |need;
    fetch_class = need[0] ? 2'd0 : need[1] ? 2'd1 : need[2] ? 2'd2 : 2'd3;
  end

  // Copy of the held table
  lfa_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(PCHUNK_CNT_W)
  ) u_owner_held_ram (
      .clk_i  (clk_i),
      .we_i   (acct_we_i),
      .waddr_i(acct_ctx_i),
      .wdata_i(acct_held_i),
      .re_i   (fetch_go),
      .raddr_i(owner_ctx[fetch_class]),
      .rdata_o(held_rdata)
  );

  always_comb begin
    if (acct_we_i && acct_ctx_i == fetch_ctx_q) begin
      fetched = acct_held_i;
    end else if (acct_wr_valid_i && acct_wr_ctx_i == fetch_ctx_q) begin
      fetched = acct_wr_held_i;
    end else if (grant_known_i[fetch_ctx_q]) begin
      fetched = held_rdata;
    end else begin
      fetched = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= '0;
      held_q        <= '0;
      fetch_valid_q <= 1'b0;
      fetch_class_q <= '0;
      fetch_ctx_q   <= '0;
    end else begin
      fetch_valid_q <= fetch_go;
      if (fetch_go) begin
        fetch_class_q <= fetch_class;
        fetch_ctx_q   <= owner_ctx[fetch_class];
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!owner_valid_i[c] || owner_changed_i[c]) begin
          fresh_q[c] <= 1'b0;
        end else if (fetch_valid_q && fetch_class_q == 2'(c) && fetch_ctx_q == owner_ctx[c]) begin
          fresh_q[c] <= 1'b1;
          held_q[c]  <= fetched;
        end else if (acct_we_i && acct_ctx_i == owner_ctx[c]) begin
          held_q[c] <= acct_held_i;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_held_o[c] = fresh[c] ? held_q[c] : '0;
    end
  end

  assign owner_fresh_o = fresh;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Last count written per context, to check the cache against
  held_t [NUM_CTX-1:0] shadow_held_q;
  logic [NUM_CLASSES-1:0] cache_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_held_q <= '0;
    end else if (acct_we_i) begin
      shadow_held_q[acct_ctx_i] <= acct_held_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cache_match[c] = !fresh[c] ||
          held_q[c] == (grant_known_i[owner_ctx[c]] ? shadow_held_q[owner_ctx[c]] : '0);
    end
  end
`endif

  // verilator lint_off SYNCASYNCNET
  `LFA_ASSERT(a_owner_fresh_ctx, &cache_match, clk_i, rst_ni)
  `LFA_ASSERT(a_owner_one_fetch, fetch_go |-> !(fetch_valid_q && fetch_class_q == fetch_class),
              clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET
  `LFA_COVER(c_owner_fetch_forward, fetch_valid_q && acct_we_i && acct_ctx_i == fetch_ctx_q, clk_i,
             rst_ni)
  `LFA_COVER(c_owner_fetch_dropped, fetch_valid_q && fetch_ctx_q != owner_ctx[fetch_class_q],
             clk_i, rst_ni)

endmodule
