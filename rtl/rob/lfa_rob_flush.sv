// Restart flush of one source at a time. Egress is paused until every cell
// already committed has left and the source's last cell in flight is written;
// then its open packets are cut, its chunks freed slot by slot and its
// context records cleared, one class per cycle, before flush_done.

`include "lfa_assert.svh"

module lfa_rob_flush
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                   clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   flush_valid_i,
    input  node_t                  flush_src_i,
    output logic                   flush_done_o,
    output logic   [NUM_NODES-1:0] pend_o,
    output logic                   pause_o,
    // source, context and slot under work
    output node_t                  src_o,
    output class_t                 cls_o,
    output logic   [          1:0] index_o,
    input  logic                   quiet_i,
    input  logic                   owner_i,
    input  logic                   room_i,
    input  logic                   chunks_i,
    input  logic                   unreleased_i,
    // actions
    output logic                   push_o,
    output logic                   free_o,
    output logic                   drop_o,
    output logic                   reset_o
);

  flush_e state_q;
  node_t src_q;
  class_t cls_q;
  logic [1:0] index_q;
  logic [NUM_NODES-1:0] pend_q;
  logic done_q;
  node_t first_pending;

  always_comb begin
    first_pending = '0;
    for (int n = NUM_NODES - 1; n >= 0; n--) begin
      if (pend_q[n]) begin
        first_pending = node_t'(n);
      end
    end
  end

  assign pend_o = pend_q;
  assign pause_o = (state_q != FL_IDLE);
  assign src_o = src_q;
  assign cls_o = cls_q;
  assign index_o = index_q;
  assign push_o = (state_q == FL_OWN) && owner_i && room_i;
  assign free_o = (state_q == FL_SLOT) && chunks_i && (index_q == 2'd3);
  assign drop_o = (state_q == FL_SLOT) && chunks_i && unreleased_i;
  assign reset_o = (state_q == FL_RESET);
  assign flush_done_o = done_q;

  // Idle with nothing pending, the sequencer holds still
  logic flush_clk;

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     ((state_q != FL_IDLE) || (|pend_q) || flush_valid_i || done_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (flush_clk)
  );

  always_ff @(posedge flush_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FL_IDLE;
      src_q   <= '0;
      cls_q   <= '0;
      index_q <= '0;
      pend_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        FL_IDLE: begin
          if (|pend_q) begin
            src_q   <= first_pending;
            state_q <= FL_WAIT;
          end
        end
        FL_WAIT: begin
          if (quiet_i) begin
            cls_q   <= '0;
            state_q <= FL_OWN;
          end
        end
        FL_OWN: begin
          if (push_o || !owner_i) begin
            cls_q   <= cls_q + class_t'(1);
            index_q <= '0;
            if (cls_q == class_t'(NUM_CLASSES - 1)) begin
              state_q <= FL_SLOT;
            end
          end
        end
        FL_SLOT: begin
          if (chunks_i) begin
            index_q <= index_q + 2'd1;
          end else begin
            cls_q <= cls_q + class_t'(1);
            if (cls_q == class_t'(NUM_CLASSES - 1)) begin
              state_q <= FL_RESET;
            end
          end
        end
        FL_RESET: begin
          cls_q <= cls_q + class_t'(1);
          if (cls_q == class_t'(NUM_CLASSES - 1)) begin
            state_q <= FL_DONE;
          end
        end
        default: begin
          done_q  <= 1'b1;
          state_q <= FL_IDLE;
        end
      endcase

      // A request for the source in hand during its last cycle stays pending
      for (int n = 0; n < NUM_NODES; n++) begin
        if (flush_valid_i && flush_src_i == node_t'(n)) begin
          pend_q[n] <= 1'b1;
        end else if (state_q == FL_DONE && src_q == node_t'(n)) begin
          pend_q[n] <= 1'b0;
        end
      end
    end
  end

  `LFA_ASSERT(a_state_known, state_q inside {FL_IDLE, FL_WAIT, FL_OWN, FL_SLOT, FL_RESET, FL_DONE},
              clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_done_known, {flush_done_o, pend_o}, clk_i, rst_ni)

endmodule
