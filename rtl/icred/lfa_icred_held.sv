// Last-chunk report held for the cell that crossed. When a GRANT makes the
// chunk at dseq the last granted one while the cell that brought dseq there is
// still inside icred, a report now would show the sent edge short of that chunk.
// We hold the report until the commit hands that cell to ltx. One such wait at
// a time, and a second one is reported at once as before.

`include "lfa_assert.svh"

module lfa_icred_held
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic  clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic  rst_ni,
    // verilator lint_on SYNCASYNCNET
    // grant stage
    input  logic  grant_last_chunk_i,
    input  voq_t  grant_voq_i,
    input  seq_t  grant_last_seq_i,
    input  logic  grant_inside_i,
    // commit
    input  logic  cm_send_i,
    input  logic  cm_drop_i,
    input  voq_t  cm_voq_i,
    input  seq_t  cm_seq_i,
    // destination-wide change
    input  logic  ap_valid_i,
    input  node_t ap_node_i,
    output logic  defer_o,
    output logic  fire_o
);

  logic held_valid_q;
  voq_t held_voq_q;
  seq_t held_seq_q;
  logic held_end;
  logic held_node_reset;
  logic grant_node_reset;
  logic grant_cell_now;

  assign held_node_reset = ap_valid_i && (voq_node(held_voq_q) == ap_node_i);
  assign grant_node_reset = ap_valid_i && (voq_node(grant_voq_i) == ap_node_i);
  assign grant_cell_now = cm_send_i && (cm_voq_i == grant_voq_i) && (cm_seq_i == grant_last_seq_i);
  assign fire_o = held_valid_q && cm_send_i && (cm_voq_i == held_voq_q) && (cm_seq_i == held_seq_q);
  assign held_end = held_valid_q &&
      (fire_o || (cm_drop_i && (cm_voq_i == held_voq_q)) || held_node_reset);
  assign defer_o = grant_last_chunk_i && grant_inside_i && !grant_cell_now && !grant_node_reset &&
      (!held_valid_q || held_end || (held_voq_q == grant_voq_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_voq_q   <= '0;
      held_seq_q   <= '0;
    end else begin
      if (defer_o) begin
        held_valid_q <= 1'b1;
        held_voq_q   <= grant_voq_i;
        held_seq_q   <= grant_last_seq_i;
      end else if (held_end) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  `LFA_ASSERT_KNOWN(a_defer_known, defer_o, clk_i, rst_ni)
  `LFA_COVER(c_last_chunk_held, fire_o, clk_i, rst_ni)
  `LFA_COVER(c_last_chunk_held_busy,
             grant_last_chunk_i && grant_inside_i && !defer_o && held_valid_q, clk_i, rst_ni)

endmodule
