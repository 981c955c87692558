// Round-robin pick over a request vector, searched as a tree

`include "lfa_assert.svh"

module lfa_icred_rr #(
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned IDX_W = $clog2(WIDTH)
) (
    input  logic             clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [WIDTH-1:0] req_i,
    input  logic [IDX_W-1:0] last_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] idx_o
);

  localparam int unsigned LEVELS = IDX_W + 1;
  localparam int unsigned LEAVES = 2 * WIDTH;

  // Requests above the last winner come first, then the wrapped copy
  logic [LEAVES-1:0] leaf;

  for (genvar i = 0; i < WIDTH; i++) begin : g_mask
    if (i == 0) begin : g_first
      assign leaf[i] = 1'b0;
    end else begin : g_rest
      assign leaf[i] = req_i[i] && (IDX_W'(i) > last_i);
    end
    assign leaf[WIDTH+i] = req_i[i];
  end

  // Find-first tree, lowest index wins
  logic [LEVELS:0][LEAVES-1:0] node_valid;
  logic [LEVELS:0][LEAVES-1:0][IDX_W-1:0] node_idx;

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    assign node_valid[0][i] = leaf[i];
    assign node_idx[0][i]   = IDX_W'(i % WIDTH);
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    for (genvar i = 0; i < LEAVES; i++) begin : g_node
      if (i < NODES) begin : g_used
        assign node_valid[level][i] = node_valid[level-1][2*i] || node_valid[level-1][2*i+1];
        assign node_idx[level][i] = node_valid[level-1][2*i] ?
            node_idx[level-1][2*i] : node_idx[level-1][2*i+1];
      end else begin : g_spare
        assign node_valid[level][i] = 1'b0;
        assign node_idx[level][i]   = '0;
      end
    end
  end

  assign valid_o = node_valid[LEVELS][0];
  assign idx_o   = node_idx[LEVELS][0];

  `LFA_ASSERT(a_rr_hit, valid_o |-> req_i[idx_o], clk_i, rst_ni)
  `LFA_ASSERT(a_rr_any, (|req_i) == valid_o, clk_i, rst_ni)

endmodule
