// One write stream to rob
//
// The picker in lfa_lrx hands the stream a cell and its link, at the earliest in
// the cycle of the last row read of the cell before, so cells follow each other
// without a gap. Rows are read one per cycle while the output FIFO has room for
// every read in flight, and payload past the cell length is zeroed on the way out.
// A lower cell yields the read port of its link to a class 3 cell of the same link.

`include "lfa_assert.svh"

module lfa_lrx_stream
  import lfa_pkg::*;
  import lfa_lrx_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // cell start from the picker
    input  logic                                    take_i,
    input  logic       [LINK_IDX_W-1:0]             take_link_i,
    input  data_desc_t                              take_desc_i,
    output logic                                    free_o,
    output logic                                    near_o,
    output logic                                    hold_o,
    output logic                                    top_o,
    output logic       [LINK_IDX_W-1:0]             link_o,
    // link buffer reads
    output logic                                    want_o,
    input  logic                                    yield_i,
    output logic       [ NUM_LINKS-1:0]             release_o,
    output logic       [ NUM_LINKS-1:0]             rd_en_o,
    output ring_row_t                               rd_addr_o,
    input  logic       [ NUM_LINKS-1:0][HOST_W-1:0] rd_data_i,
    // cells to rob
    output logic                                    valid_o,
    input  logic                                    ready_i,
    output logic                                    sop_o,
    output logic                                    eop_o,
    output rx_cell_t                                hdr_o,
    output logic       [    HOST_W-1:0]             data_o
);

  localparam int unsigned BEAT_W = LEN_W - BEAT_SHIFT;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_AW = $clog2(OUT_DEPTH);

  typedef struct packed {
    logic              sop;
    logic              eop;
    rx_cell_t          hdr;
    logic [HOST_W-1:0] data;
  } out_beat_t;

  // Cell being read
  logic active_q;
  logic [LINK_IDX_W-1:0] link_q;
  rx_cell_t cell_q;
  ring_row_t row_q;
  logic [BEAT_W-1:0] beat_q;

  // Read in flight, one cycle behind the issue
  logic pending_q;
  logic [LINK_IDX_W-1:0] pending_link_q;
  logic pending_sop_q;
  logic pending_eop_q;
  rx_cell_t pending_cell_q;

  // Output FIFO
  out_beat_t [OUT_DEPTH-1:0] out_q;
  logic [OUT_AW-1:0] out_rd_q;
  logic [OUT_AW-1:0] out_wr_q;
  logic [OUT_AW:0] out_count_q;

  logic [BEAT_W-1:0] final_beat;
  logic want;
  logic issue;
  logic last_beat;
  logic out_pop;

  assign final_beat = cell_q.len_m1[LEN_W-1:BEAT_SHIFT];
  assign want = active_q && ((out_count_q + (OUT_AW + 1)'(pending_q)) < (OUT_AW + 1)'(OUT_DEPTH));
  assign issue = want && !yield_i;
  assign last_beat = beat_q == final_beat;

  // State for the picker
  assign free_o = !active_q || (issue && last_beat);
  assign hold_o = active_q && !(issue && last_beat);
  assign near_o = !active_q || ((final_beat - beat_q) < BEAT_W'(NEAR_BEATS));
  assign top_o = active_q && (cell_q.cls == 2'd3);
  assign link_o = link_q;
  assign want_o = want;

  always_comb begin
    rd_en_o = '0;
    release_o = '0;
    rd_en_o[link_q] = issue;
    release_o[link_q] = issue && last_beat;
  end

  assign rd_addr_o = row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      link_q <= '0;
      row_q <= '0;
      beat_q <= '0;
      pending_q <= 1'b0;
      pending_link_q <= '0;
      pending_sop_q <= 1'b0;
      pending_eop_q <= 1'b0;
    end else begin
      if (pending_q != issue) begin
        pending_q <= issue;
      end
      if (issue) begin
        pending_link_q <= link_q;
        pending_sop_q <= beat_q == '0;
        pending_eop_q <= last_beat;
        row_q <= row_q + ring_row_t'(1);
        beat_q <= beat_q + BEAT_W'(1);
      end
      if (take_i) begin
        active_q <= 1'b1;
        link_q <= take_link_i;
        row_q <= take_desc_i.start[RING_AW-1:0];
        beat_q <= '0;
      end else if (issue && last_beat) begin
        active_q <= 1'b0;
      end
    end
  end

  // Cell header registers
  rx_cell_t cell_d;
  rx_cell_t pending_cell_d;
  logic cell_en;
  logic cell_clk;

  assign cell_d = take_i ? take_desc_i.hdr : cell_q;
  assign pending_cell_d = issue ? cell_q : pending_cell_q;
  assign cell_en = take_i || issue || !rst_ni;

  lfa_clk_gate u_cell_gate (
      .clk_i    (clk_i),
      .en_i     (cell_en),
      .test_en_i(1'b0),
      .gclk_o   (cell_clk)
  );

  always_ff @(posedge cell_clk) begin
    cell_q <= cell_d;
    pending_cell_q <= pending_cell_d;
  end

  // Bytes past the length are zeroed on the last beat
  out_beat_t arrive;

  always_comb begin
    arrive.sop  = pending_sop_q;
    arrive.eop  = pending_eop_q;
    arrive.hdr  = pending_cell_q;
    arrive.data = rd_data_i[pending_link_q];
    if (pending_eop_q) begin
      for (int unsigned byte_idx = 0; byte_idx < BEAT_BYTES; byte_idx++) begin
        if (byte_idx > int'(pending_cell_q.len_m1[BEAT_SHIFT-1:0])) begin
          arrive.data[8*byte_idx+:8] = 8'd0;
        end
      end
    end
  end

  assign out_pop = valid_o && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q <= '0;
      out_wr_q <= '0;
      out_count_q <= '0;
    end else begin
      if (out_pop) begin
        out_rd_q <= out_rd_q + OUT_AW'(1);
      end
      if (pending_q) begin
        out_wr_q <= out_wr_q + OUT_AW'(1);
      end
      if (pending_q != out_pop) begin
        out_count_q <= out_count_q + (OUT_AW + 1)'(pending_q) - (OUT_AW + 1)'(out_pop);
      end
    end
  end

  // Output FIFO entries
  out_beat_t [OUT_DEPTH-1:0] out_d;
  logic out_en;
  logic out_clk;

  always_comb begin
    out_d = out_q;
    if (pending_q) begin
      out_d[out_wr_q] = arrive;
    end
  end

  assign out_en = pending_q || !rst_ni;

  lfa_clk_gate u_out_gate (
      .clk_i    (clk_i),
      .en_i     (out_en),
      .test_en_i(1'b0),
      .gclk_o   (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_q <= out_d;
  end

  assign valid_o = out_count_q != '0;
  assign sop_o   = out_q[out_rd_q].sop;
  assign eop_o   = out_q[out_rd_q].eop;
  assign hdr_o   = out_q[out_rd_q].hdr;
  assign data_o  = out_q[out_rd_q].data;

  `LFA_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, {sop_o, eop_o, hdr_o, data_o}, clk_i, rst_ni)
  `LFA_ASSERT(a_out_no_overflow, !pending_q || (out_count_q < (OUT_AW + 1)'(OUT_DEPTH)) || out_pop,
              clk_i, rst_ni)
  `LFA_ASSERT(a_take_free, !take_i || free_o, clk_i, rst_ni)
  `LFA_ASSERT(a_read_onehot, $onehot0(rd_en_o), clk_i, rst_ni)
  `LFA_ASSERT(a_top_never_yields, !(yield_i && top_o), clk_i, rst_ni)
  `LFA_ASSERT(a_beat_in_cell, !active_q || (beat_q <= final_beat), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_out_known, valid_o ? {sop_o, eop_o, hdr_o, data_o} : '0, clk_i, rst_ni)
  `LFA_ASSERT(a_cell_gate, !cell_en |-> (cell_d == cell_q) && (pending_cell_d == pending_cell_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_out_gate, !out_en |-> out_d == out_q, clk_i, rst_ni)
  `LFA_COVER(c_back_to_back, issue && last_beat && take_i, clk_i, rst_ni)
  `LFA_COVER(c_stalled, valid_o && !ready_i, clk_i, rst_ni)
  `LFA_COVER(c_yielded, want && yield_i, clk_i, rst_ni)

endmodule
