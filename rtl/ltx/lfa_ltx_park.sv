// Park handshake of one fabric link and the clock gate of its parked logic.
//
// PARK goes once the link holds no cell and every class has its whole
// allocation back. From PARK to UNPARK_ACK the link sends only park and
// initialisation cells. An answer the state does not wait for is a repeat of
// an older one and is ignored. A park cell is sent again on the second timer
// tick after it left, so between one and two LINK_INIT_TIMEOUT.

`include "lfa_assert.svh"

module lfa_ltx_park
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,
    input  logic link_is_up_i,
    input  logic clear_i,
    input  logic init_tick_i,
    // park control
    input  logic park_req_i,
    output logic parked_o,
    output logic park_done_o,
    output logic unpark_done_o,
    output logic park_retry_o,
    // handshake cells
    input  logic msg_park_ack_i,
    input  logic msg_unpark_ack_i,
    input  logic park_start_i,
    input  logic drained_i,
    output logic active_o,
    output logic quiet_o,
    output logic park_send_o,
    output logic park_wait_o,
    output logic park_go_o,
    // parked link clock
    input  logic cur_active_i,
    input  logic frame_busy_i,
    output logic gate_en_o,
    output logic gclk_o
);

  park_state_e park_q;
  park_state_e park_d;
  logic park_send_q;
  logic park_send_d;
  logic retry_armed_q;
  logic retry_armed_d;
  logic retry_due;
  logic park_done;
  logic unpark_done;
  logic park_retry;

  assign quiet_o   = park_q == PS_PARK_WAIT || park_q == PS_PARKED || park_q == PS_UNPARK_WAIT;
  assign retry_due = init_tick_i && retry_armed_q && !park_send_q;

  always_comb begin
    park_d = park_q;
    park_send_d = park_send_q;
    retry_armed_d = retry_armed_q;
    park_done = 1'b0;
    unpark_done = 1'b0;
    park_retry = 1'b0;

    if (park_start_i) begin
      park_send_d   = 1'b0;
      retry_armed_d = 1'b0;
    end else if (init_tick_i && !park_send_q) begin
      retry_armed_d = 1'b1;
    end

    if (!link_up_i || clear_i) begin
      park_d = PS_ACTIVE;
      park_send_d = 1'b0;
      retry_armed_d = 1'b0;
    end else begin
      unique case (park_q)
        PS_ACTIVE: begin
          if (park_req_i && link_is_up_i) begin
            park_d = PS_DRAIN;
          end
        end
        PS_DRAIN: begin
          if (!park_req_i) begin
            park_d = PS_ACTIVE;
          end else if (drained_i) begin
            park_d = PS_PARK_WAIT;
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
          end
        end
        PS_PARK_WAIT: begin
          if (msg_park_ack_i) begin
            park_d = PS_PARKED;
            park_send_d = 1'b0;
            park_done = 1'b1;
          end else if (retry_due) begin
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
            park_retry = 1'b1;
          end
        end
        PS_PARKED: begin
          if (!park_req_i) begin
            park_d = PS_UNPARK_WAIT;
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
          end
        end
        PS_UNPARK_WAIT: begin
          if (msg_unpark_ack_i) begin
            park_d = park_req_i ? PS_DRAIN : PS_ACTIVE;
            park_send_d = 1'b0;
            unpark_done = 1'b1;
          end else if (retry_due) begin
            park_send_d = 1'b1;
            retry_armed_d = 1'b0;
            park_retry = 1'b1;
          end
        end
        default: begin
          park_d = PS_ACTIVE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q        <= PS_ACTIVE;
      park_send_q   <= 1'b0;
      retry_armed_q <= 1'b0;
    end else begin
      park_q        <= park_d;
      park_send_q   <= park_send_d;
      retry_armed_q <= retry_armed_d;
    end
  end

  assign parked_o = park_q == PS_PARKED && !cur_active_i && !frame_busy_i;
  assign park_done_o = park_done;
  assign unpark_done_o = unpark_done;
  assign park_retry_o = park_retry;
  assign active_o = park_q == PS_ACTIVE;
  assign park_send_o = park_send_q;
  assign park_wait_o = park_q == PS_PARK_WAIT;
  assign park_go_o = park_q == PS_DRAIN && park_d == PS_PARK_WAIT;

  // Parked link clock. The enable looks at the next park state, so the gated
  // logic sees the cycle in which the link leaves PARKED, and it opens at once
  // when link-up falls.
  // A repeated PARK may still be on its way out when PARK_ACK comes, so the
  // clock also runs until the sequencer and the frame are empty.
  assign gate_en_o = park_q != PS_PARKED || park_d != PS_PARKED || !link_up_i || cur_active_i ||
      frame_busy_i;

  lfa_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en_o),
      .test_en_i(1'b0),
      .gclk_o   (gclk_o)
  );

  `LFA_COVER(c_park_retry, park_retry, clk_i, rst_ni)
  `LFA_COVER(c_unpark_on_change_of_mind, park_q == PS_PARK_WAIT && !park_req_i && msg_park_ack_i,
             clk_i, rst_ni)

endmodule
