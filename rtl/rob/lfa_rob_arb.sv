// Egress arbiter, one cell decision per cycle. An expired owner is cut first,
// then class 3 goes strictly ahead of classes 0 to 2, which share by weighted
// round robin in cells. Inside a class the owner of the open packet keeps it;
// with no owner a round robin over the ready sources picks the next packet.

`include "lfa_assert.svh"

module lfa_rob_arb
  import lfa_pkg::*;
(
    input  logic                                  clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic  [            2:0][WEIGHT_W-1:0] weight_i,
    input  logic  [    NUM_CTX-1:0]               ready_i,
    input  logic  [NUM_CLASSES-1:0]               own_valid_i,
    input  node_t [NUM_CLASSES-1:0]               own_node_i,
    input  logic  [NUM_CLASSES-1:0]               idle_expired_i,
    input  logic  [NUM_CLASSES-1:0]               class_busy_i,
    input  logic  [NUM_CLASSES-1:0]               enable_i,
    output logic                                  sel_valid_o,
    output ctx_t                                  sel_ctx_o,
    output logic                                  sel_idle_o
);

  node_t [NUM_CLASSES-1:0] rr_q;
  logic [1:0] wrr_class_q;
  logic [WEIGHT_W-1:0] wrr_credit_q;

  logic [NUM_CLASSES-1:0] cand;
  node_t [NUM_CLASSES-1:0] cand_node;
  logic [NUM_CLASSES-1:0] idle_ok;
  class_t sel_class;
  logic sel_wrr;

  // First set bit at or after start, wrapping
  function automatic logic [NODE_W:0] rr_pick(logic [NUM_NODES-1:0] req, node_t start);
    logic [2*NUM_NODES-1:0] doubled;
    logic [NODE_W:0] found;
    doubled = {req, req} >> start;
    found   = '0;
    for (int n = NUM_NODES - 1; n >= 0; n--) begin
      if (doubled[n]) begin
        found = {1'b1, node_t'(start + node_t'(n))};
      end
    end
    return found;
  endfunction

  // Candidates per class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [NUM_NODES-1:0] class_ready;
      logic [NODE_W:0] pick;
      for (int n = 0; n < NUM_NODES; n++) begin
        class_ready[n] = ready_i[voq_of(node_t'(n), class_t'(c))];
      end
      pick = rr_pick(class_ready, rr_q[c]);
      if (own_valid_i[c]) begin
        cand[c] = class_ready[own_node_i[c]];
        cand_node[c] = own_node_i[c];
      end else begin
        cand[c] = pick[NODE_W];
        cand_node[c] = pick[NODE_W-1:0];
      end
      idle_ok[c] = idle_expired_i[c] && own_valid_i[c] && !class_busy_i[c];
    end
  end

  // Class choice. A class is chosen whether or not its previous cell is still
  // being committed or its egress queue is full; if so, nothing goes this cycle.
  // Skipping to another class instead would let a lower class overtake class 3
  // and spoil the weights.
  always_comb begin
    logic [1:0] next_class;
    next_class = wrr_class_q;
    sel_valid_o = 1'b0;
    sel_idle_o = 1'b0;
    sel_class = '0;
    sel_wrr = 1'b0;
    if (|idle_ok) begin
      sel_valid_o = 1'b1;
      sel_idle_o  = 1'b1;
      for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
        if (idle_ok[c]) begin
          sel_class = class_t'(c);
        end
      end
    end else if (cand[3]) begin
      sel_valid_o = 1'b1;
      sel_class   = 2'd3;
    end else if (cand[wrr_class_q] && wrr_credit_q != '0) begin
      sel_valid_o = 1'b1;
      sel_class = wrr_class_q;
      sel_wrr = 1'b1;
    end else begin
      next_class = wrr_class_q;
      for (int step = 0; step < 3; step++) begin
        next_class = (next_class == 2'd2) ? 2'd0 : next_class + 2'd1;
        if (cand[next_class] && !sel_valid_o) begin
          sel_valid_o = 1'b1;
          sel_class = next_class;
          sel_wrr = 1'b1;
        end
      end
    end
    sel_valid_o = sel_valid_o && !class_busy_i[sel_class] && enable_i[sel_class];
    sel_ctx_o   = voq_of(sel_idle_o ? own_node_i[sel_class] : cand_node[sel_class], sel_class);
  end

  // Pointers move only on a taken decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      wrr_class_q <= '0;
      wrr_credit_q <= '0;
    end else if (sel_valid_o && !sel_idle_o) begin
      if (!own_valid_i[sel_class]) begin
        rr_q[sel_class] <= cand_node[sel_class] + node_t'(1);
      end
      if (sel_wrr) begin
        if (sel_class == wrr_class_q && wrr_credit_q != '0) begin
          wrr_credit_q <= wrr_credit_q - WEIGHT_W'(1);
        end else begin
          wrr_class_q  <= sel_class;
          wrr_credit_q <= (weight_i[sel_class] == '0) ? '0 : weight_i[sel_class] - WEIGHT_W'(1);
        end
      end
    end
  end

  `LFA_ASSERT(a_wrr_class, wrr_class_q != 2'd3, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_sel_known, sel_valid_o, clk_i, rst_ni)

endmodule
