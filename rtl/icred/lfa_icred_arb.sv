// Pick arbitration. We mark a VOQ eligible from the avail and cred bitmaps,
// counting its picks still in P1 and P2, and the scheduler picks one VOQ a
// cycle among the eligible ones. A VOQ with a return or flush in P1 or P2 waits,
// and a VOQ in drop mode needs no credit but waits for its destination to drain.

`include "lfa_assert.svh"

module lfa_icred_arb
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                                      clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                      enable_i,
    input  logic                                      hold_i,
    input  logic     [  NUM_NODES-1:0]                peer_en_i,
    input  logic     [  NUM_NODES-1:0]                sync_i,
    input  logic     [  NUM_NODES-1:0]                quiet_i,
    input  logic     [    NUM_VOQ-1:0]                nonempty_i,
    input  logic     [    NUM_VOQ-1:0]                drop_i,
    input  sat_t     [    NUM_VOQ-1:0]                avail_i,
    input  sat_t     [    NUM_VOQ-1:0]                cred_i,
    // pick stages
    input  logic                                      p1_valid_i,
    input  pick_op_e                                  p1_op_i,
    input  voq_t                                      p1_voq_i,
    input  logic                                      p2_valid_i,
    input  pick_op_e                                  p2_op_i,
    input  voq_t                                      p2_voq_i,
    // scheduler
    input  logic     [NUM_CLASSES-1:0]                class_ok_i,
    input  logic                                      hi_room_i,
    input  logic                                      lo_room_i,
    input  logic     [            2:0][QUANTUM_W-1:0] quantum_i,
    input  logic                                      deq_valid_i,
    input  voq_t                                      deq_voq_i,
    input  logic     [      LEN_W-1:0]                deq_len_m1_i,
    output logic                                      take_hi_o,
    output logic                                      take_lo_o,
    output logic                                      pick_valid_o,
    output voq_t                                      pick_voq_o
);

  logic [NUM_CLASSES-1:0][NUM_NODES-1:0] elig;

  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      node_t node;
      logic  base;
      logic  in_p1;
      logic  in_p2;
      logic  busy;
      sat_t  ahead;
      node = voq_node(voq_t'(v));
      base = enable_i && !hold_i && peer_en_i[node] && sync_i[node] && nonempty_i[v];
      in_p1 = p1_valid_i && (p1_voq_i == voq_t'(v));
      in_p2 = p2_valid_i && (p2_voq_i == voq_t'(v));
      busy = (in_p1 && (p1_op_i != OP_PICK)) || (in_p2 && (p2_op_i != OP_PICK));
      ahead = sat_t'(in_p1) + sat_t'(in_p2);
      elig[voq_class(voq_t'(v))][node] = base && !busy &&
          (drop_i[v] ? quiet_i[node] && !(pick_valid_o && (voq_node(pick_voq_o) == node)) &&
           (avail_i[v] != '0) : (avail_i[v] > ahead) && (cred_i[v] > ahead));
    end
  end

  logic [LEN_W:0] charge_bytes;

  assign charge_bytes = {1'b0, deq_len_m1_i} + (LEN_W + 1)'(1);

  lfa_icred_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .elig_i        (elig),
      .class_ok_i    (class_ok_i),
      .hi_room_i     (hi_room_i),
      .lo_room_i     (lo_room_i),
      .quantum_i     (quantum_i),
      .charge_valid_i(deq_valid_i),
      .charge_class_i(voq_class(deq_voq_i)),
      .charge_bytes_i(charge_bytes),
      .take_hi_o     (take_hi_o),
      .take_lo_o     (take_lo_o),
      .pick_valid_o  (pick_valid_o),
      .pick_voq_o    (pick_voq_o)
  );

  // The avail bitmap agrees with ibuf once the pick in P2 is counted; a flush in
  // P1 or P2 has emptied the list in ibuf already
  for (genvar v = 0; v < NUM_VOQ; v++) begin : g_voq_checks
    logic in_p2;
    logic flushing;
    assign in_p2 = p2_valid_i && (p2_op_i == OP_PICK) && (p2_voq_i == voq_t'(v));
    assign flushing = (p1_valid_i && (p1_op_i == OP_FLUSH) && (p1_voq_i == voq_t'(v))) ||
        (p2_valid_i && (p2_op_i == OP_FLUSH) && (p2_voq_i == voq_t'(v)));
    `LFA_ASSERT(a_avail_exact, !flushing |-> (nonempty_i[v] == (avail_i[v] > sat_t'(in_p2))), clk_i,
                rst_ni)
  end

  `LFA_COVER(c_back_to_back, pick_valid_o && $past(pick_valid_o) && (pick_voq_o == $past
             (pick_voq_o)), clk_i, rst_ni)

endmodule
