// Word assembly, CRC and gasket output of one link.
//
// The sequencer in lfa_ltx_link asks for one word at a time. We read the
// payload word from the transmit buffer, shift it by the 4-byte header tail,
// run the CRC and queue the word for the gasket. A request is only made while
// the output queue has room for it, so the pipeline never stalls internally.
// The words of a queue cell stay pending under its tag until its first word
// is on offer, and a pending cell that the link kills is skipped at the head
// of the queue without being offered.

`include "lfa_assert.svh"

module lfa_ltx_frame
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    free_clk_i,
    input  logic                    clk_en_i,
    input  logic                    rst_ni,
    input  logic                    link_up_i,
    // word requests
    input  logic                    req_valid_i,
    input  word_req_t               req_i,
    input  logic      [  ROW_W-1:0] req_row_i,
    output logic                    space_o,
    output logic                    busy_o,
    // transmit buffer write
    input  logic                    wr_valid_i,
    input  logic      [  ROW_W-1:0] wr_row_i,
    input  logic      [ HOST_W-1:0] wr_data_i,
    // gasket
    output logic                    tx_valid_o,
    input  logic                    tx_ready_i,
    output logic      [ LINK_W-1:0] tx_data_o,
    // pending queue cells
    input  logic      [PENDING-1:0] kill_i,
    output logic                    started_o,
    output logic                    started_tag_o,
    // first word of a data cell moved
    output logic                    cell_out_o,
    output logic                    pkt_out_o,
    output class_t                  cell_cls_o
);

  logic [HOST_W-1:0] row_data;
  logic s1_valid_q;
  word_req_t s1_req_q;
  logic [31:0] carry_q;
  logic [31:0] crc_q;
  logic [63:0] payload;
  logic [63:0] payload_masked;
  logic [31:0] word_lo;
  logic [31:0] word_hi;
  logic [63:0] crc_data;
  logic [63:0] word;
  logic [31:0] crc_base;
  logic [31:0] crc64;
  logic [31:0] crc32;
  logic [OUT_DEPTH-1:0][LINK_W-1:0] out_q;
  logic [OUT_DEPTH-1:0] out_first_q;
  logic [OUT_DEPTH-1:0] out_lead_q;
  logic [OUT_DEPTH-1:0] out_tag_q;
  logic [OUT_DEPTH-1:0] out_pend_q;
  logic [OUT_DEPTH-1:0] out_dead_q;
  logic occupied;
  logic skip;
  logic [OUT_PTR_W-1:0] out_head_q;
  logic [OUT_PTR_W-1:0] out_tail_q;
  logic [OUT_CNT_W-1:0] out_count_q;
  logic push;
  logic pop;

  // Transmit buffer
  lfa_ram_1r1w #(
      .DEPTH(RAM_ROWS),
      .WIDTH(HOST_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(RAM_ROW_W'(wr_row_i)),
      .wdata_i(wr_data_i),
      .re_i   (req_valid_i && req_i.read),
      .raddr_i(RAM_ROW_W'(req_row_i)),
      .rdata_o(row_data)
  );

  // Request stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_valid_i && link_up_i;
    end
  end

  // Word path clock, from the free-running clock and the link clock enable so
  // that no clock gate is fed by another one
  word_req_t s1_req_d;
  logic [31:0] carry_d;
  logic [31:0] crc_d;
  logic word_en;
  logic word_clk;

  assign word_en = (clk_en_i && (req_valid_i || s1_valid_q)) || !rst_ni;

  lfa_clk_gate u_word_gate (
      .clk_i    (free_clk_i),
      .en_i     (word_en),
      .test_en_i(1'b0),
      .gclk_o   (word_clk)
  );

  assign s1_req_d = req_valid_i ? req_i : s1_req_q;

  always_ff @(posedge word_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_req_q <= '0;
    end else begin
      s1_req_q <= s1_req_d;
    end
  end

  // Word assembly
  assign payload = row_data[LINK_W*s1_req_q.lane+:LINK_W];

  always_comb begin
    for (int byte_idx = 0; byte_idx < 8; byte_idx++) begin
      payload_masked[8*byte_idx+:8] = s1_req_q.keep[byte_idx] ? payload[8*byte_idx+:8] : 8'd0;
    end
  end

  assign word_lo  = s1_req_q.word1 ? s1_req_q.hdr[31:0] : carry_q;
  assign crc_base = s1_req_q.word0 ? CRC32_INIT : crc_q;

  // The last word carries the CRC of its own low half, so we feed the CRC
  // from the word without its CRC half
  assign crc_data = s1_req_q.word0 ? s1_req_q.hdr : {payload_masked[31:0], word_lo};

  assign crc64 = crc_apply(CRC_MASK64, crc_base, crc_data);
  assign crc32 = crc_apply(CRC_MASK32, crc_base, crc_data);

  assign word_hi = s1_req_q.last ? ~crc32 : payload_masked[31:0];
  assign word    = s1_req_q.word0 ? s1_req_q.hdr : {word_hi, word_lo};

  assign carry_d = (s1_valid_q && s1_req_q.read) ? payload_masked[63:32] : carry_q;
  assign crc_d   = s1_valid_q ? crc64 : crc_q;

  always_ff @(posedge word_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
      crc_q   <= CRC32_INIT;
    end else begin
      carry_q <= carry_d;
      crc_q   <= crc_d;
    end
  end

  // Output queue
  assign push = s1_valid_q && link_up_i;
  assign occupied = out_count_q != '0;
  assign skip = occupied && out_dead_q[out_head_q];
  assign pop = (tx_valid_o && tx_ready_i) || skip;
  assign space_o = (out_count_q + OUT_CNT_W'(s1_valid_q)) < OUT_CNT_W'(OUT_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
    end else if (!link_up_i) begin
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (push) begin
        out_tail_q <= out_tail_q + 1'b1;
      end
      if (pop) begin
        out_head_q <= out_head_q + 1'b1;
      end
      out_count_q <= out_count_q + OUT_CNT_W'(push) - OUT_CNT_W'(pop);
    end
  end

  // Output words share the word path clock, as push implies s1_valid_q
  logic [OUT_DEPTH-1:0][LINK_W-1:0] out_d;
  logic [OUT_DEPTH-1:0] out_first_d;
  logic [OUT_DEPTH-1:0] out_lead_d;
  logic [OUT_DEPTH-1:0] out_tag_d;

  always_comb begin
    out_d = out_q;
    out_first_d = out_first_q;
    out_lead_d = out_lead_q;
    out_tag_d = out_tag_q;
    if (push) begin
      out_d[out_tail_q] = word;
      out_first_d[out_tail_q] = s1_req_q.data_first;
      out_lead_d[out_tail_q] = s1_req_q.lead;
      out_tag_d[out_tail_q] = s1_req_q.tag;
    end
  end

  always_ff @(posedge word_clk) begin
    out_q <= out_d;
  end

  always_ff @(posedge word_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_first_q <= '0;
      out_lead_q  <= '0;
      out_tag_q   <= '0;
    end else begin
      out_first_q <= out_first_d;
      out_lead_q  <= out_lead_d;
      out_tag_q   <= out_tag_d;
    end
  end

  // Pending words. A cell starts when its first word is at the head, and
  // every word of a killed cell turns dead, also the one entering the queue.
  logic started;
  logic started_tag;
  logic [OUT_DEPTH-1:0] out_pend_d;
  logic [OUT_DEPTH-1:0] out_dead_d;
  logic mark_en;
  logic mark_clk;

  assign started = occupied && out_lead_q[out_head_q] && out_pend_q[out_head_q];
  assign started_tag = out_tag_q[out_head_q];

  always_comb begin
    out_pend_d = out_pend_q;
    out_dead_d = out_dead_q;
    if (!link_up_i) begin
      out_pend_d = '0;
      out_dead_d = '0;
    end else begin
      for (int entry = 0; entry < OUT_DEPTH; entry++) begin
        if (out_pend_q[entry] && kill_i[out_tag_q[entry]]) begin
          out_pend_d[entry] = 1'b0;
          out_dead_d[entry] = 1'b1;
        end
        if (started && out_tag_q[entry] == started_tag) begin
          out_pend_d[entry] = 1'b0;
        end
      end
      if (push) begin
        out_pend_d[out_tail_q] = s1_req_q.pend && !kill_i[s1_req_q.tag] &&
            !(started && s1_req_q.tag == started_tag);
        out_dead_d[out_tail_q] = s1_req_q.pend && kill_i[s1_req_q.tag];
      end
    end
  end

  assign mark_en = (clk_en_i && (out_pend_d != out_pend_q || out_dead_d != out_dead_q)) || !rst_ni;

  lfa_clk_gate u_mark_gate (
      .clk_i    (free_clk_i),
      .en_i     (mark_en),
      .test_en_i(1'b0),
      .gclk_o   (mark_clk)
  );

  always_ff @(posedge mark_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pend_q <= '0;
      out_dead_q <= '0;
    end else begin
      out_pend_q <= out_pend_d;
      out_dead_q <= out_dead_d;
    end
  end

  assign started_o = started;
  assign started_tag_o = started_tag;

  // Valid is held low in reset, because the output count is on the link clock
  // and keeps its power-up value until that clock first runs
  assign tx_valid_o = rst_ni && occupied && !out_dead_q[out_head_q];
  assign busy_o = s1_valid_q || tx_valid_o;
  assign tx_data_o = out_q[out_head_q];

  // Cell events, from the class and last flag of the header word that moved
  // Only the type, class and last flag of the moved header are read
  // verilator lint_off UNUSEDSIGNAL
  hdr_data_t moved_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic cell_moved;
  logic event_en;
  logic event_clk;
  logic cell_out_q;
  logic pkt_out_q;
  class_t cell_cls_q;

  assign moved_hdr  = hdr_data_t'({32'd0, tx_data_o});
  assign cell_moved = tx_valid_o && tx_ready_i && out_first_q[out_head_q];
  assign event_en   = cell_moved || cell_out_q || !rst_ni;

  lfa_clk_gate u_event_gate (
      .clk_i    (free_clk_i),
      .en_i     (event_en),
      .test_en_i(1'b0),
      .gclk_o   (event_clk)
  );

  always_ff @(posedge event_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_out_q <= 1'b0;
      pkt_out_q  <= 1'b0;
      cell_cls_q <= '0;
    end else begin
      cell_out_q <= cell_moved;
      pkt_out_q  <= cell_moved && moved_hdr.last;
      cell_cls_q <= cell_moved ? class_t'(moved_hdr.cls) : cell_cls_q;
    end
  end

  assign cell_out_o = cell_out_q;
  assign pkt_out_o  = pkt_out_q;
  assign cell_cls_o = cell_cls_q;

  // Assertions
  `LFA_ASSERT_HANDSHAKE(a_tx, tx_valid_o, tx_ready_i, tx_data_o, clk_i, rst_ni && link_up_i)
  `LFA_ASSERT(a_out_no_overflow, !(push && !pop && out_count_q == OUT_CNT_W'(OUT_DEPTH)), clk_i,
              rst_ni)
  `LFA_ASSERT(a_req_has_space, !req_valid_i || space_o, clk_i, rst_ni)
  `LFA_ASSERT(
      a_word_gate,
      !word_en |-> (s1_req_d == s1_req_q) && (carry_d == carry_q) && (crc_d == crc_q) && (out_d == out_q) && (out_first_d == out_first_q) && (out_lead_d == out_lead_q) && (out_tag_d == out_tag_q),
      clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_tx_valid_known, tx_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_tx_data_known, !tx_valid_o || !$isunknown(tx_data_o), clk_i, rst_ni)
  `LFA_ASSERT(a_mark_gate,
              (clk_en_i && !mark_en) |-> (out_pend_d == out_pend_q) && (out_dead_d == out_dead_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_started_not_killed, !(started && kill_i[started_tag]), clk_i, rst_ni)
  `LFA_ASSERT(a_dead_not_pending, (out_dead_q & out_pend_q) == '0, clk_i, rst_ni)
  `LFA_COVER(c_dead_skipped, skip, clk_i, rst_ni)
  `LFA_ASSERT(a_first_is_data,
              !(tx_valid_o && out_first_q[out_head_q]) || moved_hdr.ctype == CT_DATA, clk_i, rst_ni)

endmodule
