// Round-robin arbiter over a request bitmap, log-depth search tree

`include "lfa_assert.svh"

module lfa_egrant_rr #(
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] req_i,
    input  logic             advance_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] idx_o
);

  localparam int unsigned PAD = 2 ** IDX_W;

  logic [IDX_W-1:0] ptr_q;
  logic [WIDTH-1:0] upper;
  logic [  IDX_W:0] upper_first;
  logic [  IDX_W:0] any_first;

  // Lowest set bit, as {found, index}
  function automatic logic [IDX_W:0] first_set(logic [WIDTH-1:0] bits);
    logic [2*PAD-1:1] found;
    logic [2*PAD-1:1][IDX_W-1:0] index;
    for (int leaf = 0; leaf < PAD; leaf++) begin
      found[PAD+leaf] = (leaf < WIDTH) ? bits[leaf] : 1'b0;
      index[PAD+leaf] = IDX_W'(leaf);
    end
    for (int node = PAD - 1; node >= 1; node--) begin
      found[node] = found[2*node] | found[2*node+1];
      index[node] = found[2*node] ? index[2*node] : index[2*node+1];
    end
    return {found[1], index[1]};
  endfunction

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      upper[i] = req_i[i] && (IDX_W'(i) >= ptr_q);
    end
  end

  assign upper_first = first_set(upper);
  assign any_first = first_set(req_i);
  assign valid_o = any_first[IDX_W];
  assign idx_o = upper_first[IDX_W] ? upper_first[IDX_W-1:0] : any_first[IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (advance_i && valid_o) begin
      ptr_q <= (32'(idx_o) == WIDTH - 1) ? '0 : idx_o + 1'b1;
    end
  end

  `LFA_ASSERT(a_rr_idx_requested, valid_o |-> req_i[idx_o], clk_i, rst_ni)
  `LFA_ASSERT(a_rr_ptr_range, 32'(ptr_q) < WIDTH, clk_i, rst_ni)

endmodule
