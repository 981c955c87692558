// Dequeue scheduler. Class 3 goes first whenever it has an eligible VOQ. Classes
// 0 to 2 share by deficit round robin in bytes, charged when ibuf returns the
// descriptor, so a class can overdraw by the cells in flight and repays it next
// round. Inside a class a round robin over destinations picks the VOQ.

`include "lfa_assert.svh"

module lfa_icred_sched
  import lfa_pkg::*;
#(
    parameter int unsigned DEFICIT_W = 20
) (
    input  logic                                    clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic   [NUM_CLASSES-1:0][NUM_NODES-1:0] elig_i,
    input  logic   [NUM_CLASSES-1:0]                class_ok_i,
    input  logic                                    hi_room_i,
    input  logic                                    lo_room_i,
    input  logic   [            2:0][QUANTUM_W-1:0] quantum_i,
    input  logic                                    charge_valid_i,
    input  class_t                                  charge_class_i,
    input  logic   [        LEN_W:0]                charge_bytes_i,
    output logic                                    take_hi_o,
    output logic                                    take_lo_o,
    output logic                                    pick_valid_o,
    output voq_t                                    pick_voq_o
);

  localparam int unsigned DWRR_CLASSES = 3;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // Per-class destination round robin
  node_t [NUM_CLASSES-1:0] last_q;
  node_t [NUM_CLASSES-1:0] winner;
  logic  [NUM_CLASSES-1:0] found;
  logic  [NUM_CLASSES-1:0] ready;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    lfa_icred_rr #(
        .WIDTH(NUM_NODES)
    ) u_rr (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (elig_i[cls]),
        .last_i (last_q[cls]),
        .valid_o(found[cls]),
        .idx_o  (winner[cls])
    );
    assign ready[cls] = found[cls] && class_ok_i[cls] && ((cls == 3) ? hi_room_i : lo_room_i);
  end

  // Class choice
  logic [1:0] current_q;
  logic [1:0] current_d;
  logic [1:0] next_class;
  deficit_t [DWRR_CLASSES-1:0] deficit_q;
  deficit_t [DWRR_CLASSES-1:0] deficit_d;
  logic pick;
  class_t pick_class;
  logic rotate;

  always_comb begin
    next_class = current_q;
    for (int step = DWRR_CLASSES; step >= 1; step--) begin
      logic [1:0] candidate;
      candidate = (32'(current_q) + step >= DWRR_CLASSES) ?
          2'(32'(current_q) + step - DWRR_CLASSES) : 2'(32'(current_q) + step);
      if (ready[candidate]) begin
        next_class = candidate;
      end
    end
  end

  always_comb begin
    pick = 1'b0;
    pick_class = 2'd3;
    rotate = 1'b0;
    if (ready[3]) begin
      pick = 1'b1;
    end else if (ready[current_q] && (deficit_q[current_q] > 0)) begin
      pick = 1'b1;
      pick_class = current_q;
    end else if (|ready[2:0]) begin
      rotate = 1'b1;
    end
  end

  assign take_hi_o = pick && (pick_class == 2'd3);
  assign take_lo_o = pick && (pick_class != 2'd3);

  // Deficits: quantum on arrival of the turn, bytes on each descriptor
  always_comb begin
    deficit_d = deficit_q;
    current_d = current_q;
    // A class that loses its turn while briefly not ready keeps what it had left,
    // up to one extra quantum, so momentary gaps do not skew the shares.
    if (rotate) begin
      current_d = next_class;
      if (deficit_q[next_class] > deficit_t'(quantum_i[next_class])) begin
        deficit_d[next_class] = deficit_t'({quantum_i[next_class], 1'b0});
      end else begin
        deficit_d[next_class] = deficit_q[next_class] + deficit_t'(quantum_i[next_class]);
      end
    end
    if (charge_valid_i && (charge_class_i != 2'd3)) begin
      deficit_d[charge_class_i] = deficit_d[charge_class_i] - deficit_t'(charge_bytes_i);
    end
  end

  // Turn, deficits and pick registers move only on a pick, a rotation or a charge
  logic sched_en;
  logic sched_clk;

  assign sched_en = pick || rotate || charge_valid_i || pick_valid_o || !rst_ni;

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (sched_en),
      .test_en_i(1'b0),
      .gclk_o   (sched_clk)
  );

  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q    <= '0;
      deficit_q    <= '0;
      last_q       <= '0;
      pick_valid_o <= 1'b0;
      pick_voq_o   <= '0;
    end else begin
      current_q    <= current_d;
      deficit_q    <= deficit_d;
      pick_valid_o <= pick;
      if (pick) begin
        pick_voq_o <= voq_of(winner[pick_class], pick_class);
        last_q[pick_class] <= winner[pick_class];
      end
    end
  end

  `LFA_ASSERT(a_sched_gate, !sched_en |-> (current_d == current_q) && (deficit_d == deficit_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_current_range, current_q < 2'd3, clk_i, rst_ni)
  `LFA_ASSERT(a_pick_eligible, pick |-> elig_i[pick_class][winner[pick_class]], clk_i, rst_ni)
  `LFA_ASSERT(a_class3_first, (pick && ready[3]) |-> (pick_class == 2'd3), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_pick_known, pick_valid_o, clk_i, rst_ni)
  `LFA_COVER(c_rotate, rotate, clk_i, rst_ni)

endmodule
