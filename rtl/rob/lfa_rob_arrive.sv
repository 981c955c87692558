// Write streams from lrx. A stream holds its first beat while the header is
// looked up and checked (two cycles, one header per cycle for both streams),
// then writes the accepted cell beat by beat or swallows a dropped one.

`include "lfa_assert.svh"

module lfa_rob_arrive
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      [WR_STREAMS-1:0]                 rxs_valid_i,
    output logic      [WR_STREAMS-1:0]                 rxs_ready_o,
    input  logic      [WR_STREAMS-1:0]                 rxs_sop_i,
    input  logic      [WR_STREAMS-1:0]                 rxs_eop_i,
    input  rx_cell_t  [WR_STREAMS-1:0]                 rxs_hdr_i,
    // header lookup this cycle, check next cycle
    output logic                                       pick_valid_o,
    output ctx_t                                       pick_ctx_o,
    output chunk_no_t                                  pick_chunk_o,
    output logic                                       check_valid_o,
    output rx_cell_t                                   check_hdr_o,
    input  logic                                       accept_i,
    input  rslot_t                                     accept_slot_i,
    // beat writes
    output logic      [WR_STREAMS-1:0]                 wr_req_o,
    output rslot_t    [WR_STREAMS-1:0]                 wr_slot_o,
    output logic      [WR_STREAMS-1:0][BEAT_IDX_W-1:0] wr_beat_o,
    input  logic      [WR_STREAMS-1:0]                 wr_grant_i,
    // cells being written and cells completed
    output logic      [WR_STREAMS-1:0]                 writing_o,
    output logic      [WR_STREAMS-1:0]                 done_o,
    output ctx_t      [WR_STREAMS-1:0]                 ctx_o
);

  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);

  wstream_e [WR_STREAMS-1:0] state_q;
  rslot_t [WR_STREAMS-1:0] slot_q;
  logic [WR_STREAMS-1:0][BEAT_IDX_W-1:0] beat_q;
  logic [WR_STREAMS-1:0][BEAT_IDX_W-1:0] final_q;
  ctx_t [WR_STREAMS-1:0] ctx_q;
  logic [WR_STREAMS-1:0] xfer;
  logic [WR_STREAMS-1:0] waiting;
  logic pick_stream;
  rx_cell_t pick_hdr;
  logic favour_q;
  logic check_valid_q;
  logic check_stream_q;
  rx_cell_t check_hdr_q;

  // One header per cycle, alternating between streams
  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      waiting[w] = (state_q[w] == WS_IDLE) && rxs_valid_i[w] && rxs_sop_i[w];
    end
    pick_valid_o = |waiting;
    pick_stream = waiting[favour_q] ? favour_q : !favour_q;
    pick_hdr = rxs_hdr_i[pick_stream];
    pick_ctx_o = voq_of(pick_hdr.src, pick_hdr.cls);
    pick_chunk_o = pick_hdr.seq[SEQ_W-1:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      favour_q <= 1'b0;
    end else begin
      check_valid_q <= pick_valid_o;
      if (pick_valid_o) begin
        favour_q <= !pick_stream;
      end
    end
  end

  logic check_clk;

  lfa_clk_gate u_check_gate (
      .clk_i    (clk_i),
      .en_i     (pick_valid_o),
      .test_en_i(1'b0),
      .gclk_o   (check_clk)
  );

  always_ff @(posedge check_clk) begin
    if (pick_valid_o) begin
      check_stream_q <= pick_stream;
      check_hdr_q <= pick_hdr;
    end
  end

  assign check_valid_o = check_valid_q;
  assign check_hdr_o   = check_hdr_q;

  // Streams
  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      wr_req_o[w] = (state_q[w] == WS_WRITE) && rxs_valid_i[w];
      rxs_ready_o[w] = (state_q[w] == WS_DISCARD) || ((state_q[w] == WS_WRITE) && wr_grant_i[w]);
      xfer[w] = rxs_valid_i[w] && rxs_ready_o[w];
      done_o[w] = xfer[w] && (state_q[w] == WS_WRITE) && (beat_q[w] == final_q[w]);
      writing_o[w] = (state_q[w] == WS_WRITE);
    end
  end

  assign wr_slot_o = slot_q;
  assign wr_beat_o = beat_q;
  assign ctx_o = ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: WS_IDLE};
      beat_q  <= '0;
    end else begin
      for (int w = 0; w < WR_STREAMS; w++) begin
        unique case (state_q[w])
          WS_IDLE: begin
            if (pick_valid_o && pick_stream == 1'(w)) begin
              state_q[w] <= WS_HDR;
            end
          end
          WS_HDR: begin
            if (check_valid_q && check_stream_q == 1'(w)) begin
              state_q[w] <= accept_i ? WS_WRITE : WS_DISCARD;
              beat_q[w]  <= '0;
            end
          end
          WS_WRITE: begin
            if (done_o[w]) begin
              state_q[w] <= WS_IDLE;
            end else if (xfer[w]) begin
              beat_q[w] <= beat_q[w] + BEAT_IDX_W'(1);
            end
          end
          default: begin
            if (xfer[w] && rxs_eop_i[w]) begin
              state_q[w] <= WS_IDLE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (state_q[w] == WS_HDR && check_valid_q && check_stream_q == 1'(w)) begin
        slot_q[w]  <= accept_slot_i;
        final_q[w] <= BEAT_IDX_W'(check_hdr_q.len_m1 >> BYTE_IDX_W);
        ctx_q[w]   <= voq_of(check_hdr_q.src, check_hdr_q.cls);
      end
    end
  end

  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_stream_assert
    `LFA_ASSERT_HANDSHAKE(a_rxs, rxs_valid_i[w], rxs_ready_o[w], {rxs_sop_i[w], rxs_eop_i[w]},
                          clk_i, rst_ni)
    `LFA_ASSERT(a_rxs_sop_first, !(rxs_valid_i[w] && state_q[w] == WS_IDLE) || rxs_sop_i[w], clk_i,
                rst_ni)
    `LFA_ASSERT(a_rxs_eop_count,
                !(xfer[w] && state_q[w] == WS_WRITE) || (rxs_eop_i[w] == (beat_q[w] == final_q[w])),
                clk_i, rst_ni)
    `LFA_ASSERT(a_rxs_header_held, !(state_q[w] == WS_HDR) || (rxs_valid_i[w] && rxs_sop_i[w]),
                clk_i, rst_ni)
  end

endmodule
