// Framing, header and CRC checks of one receive link
//
// Words are registered at the port, then checked in pairs for a header whose
// check byte and type are valid. After a failure we hunt one word at a time.
// A fill word as the first word of a candidate is dropped without a count,
// because the far end sends 34 of them after every reset and link-up.
// Data payload is realigned from link words to host-beat rows and written to
// the ring speculatively, and the cell is committed one cycle after its last
// word once its CRC residue has been checked.

`include "lfa_assert.svh"

module lfa_lrx_frame
  import lfa_pkg::*;
  import lfa_lrx_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    free_clk_i,
    input  logic                                    clk_en_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    input  node_t                                   node_id_i,
    input  logic      [NUM_CLASSES-1:0][       7:0] alloc_i,
    input  logic                                    link_up_i,
    input  logic                                    rx_valid_i,
    output logic                                    rx_ready_o,
    input  logic      [     LINK_W-1:0]             rx_data_i,
    input  logic                                    link_clear_i,
    input  logic                                    link_ready_i,
    input  logic      [NUM_CLASSES-1:0][       8:0] occupancy_i,
    input  ring_ptr_t                               ring_free_i,
    input  logic                                    desc_free_i,
    output logic                                    ram_we_o,
    output ring_row_t                               ram_waddr_o,
    output logic      [     HOST_W-1:0]             ram_wdata_o,
    output ring_ptr_t                               commit_ptr_o,
    output logic                                    push_o,
    output lrx_desc_t                               push_desc_o,
    output logic                                    account_o,
    output class_t                                  account_class_o,
    output logic      [     COST_W-1:0]             account_cost_o,
    output logic                                    account_buffered_o,
    output logic                                    msg_valid_o,
    output link_msg_t                               msg_o,
    output logic                                    sync_o,
    output logic      [NUM_CLASSES-1:0][LCNT_W-1:0] sync_count_o,
    output logic                                    hdr_fail_o,
    output logic                                    hunt_word_o,
    output logic                                    crc_fail_o,
    output logic                                    overrun_o,
    output logic                                    link_init_o
);

  typedef enum logic [1:0] {
    FR_HDR0 = 2'd0,
    FR_HDR1 = 2'd1,
    FR_BODY = 2'd2
  } frame_state_e;

  // Port register
  logic word_valid_q;
  logic [LINK_W-1:0] word_q;
  logic abandon_q;
  logic ready_q;

  // Framing state
  frame_state_e state_q;
  logic hunting_q;
  logic [LINK_W-1:0] prev_q;
  logic [31:0] prev_crc_q;
  logic [31:0] crc_q;
  logic [5:0] words_left_q;
  logic [ROW_SLOT_W-1:0] slot_q;
  logic [WORDS_PER_ROW-1:0][LINK_W-1:0] row_q;
  ring_ptr_t wptr_q;
  ring_ptr_t commit_ptr_q;

  // Cell being received, held until its commit
  disp_e disp_q;
  ctype_e ctype_q;
  class_t class_q;
  logic [COST_W-1:0] cost_q;
  lrx_desc_t desc_q;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] count_q;
  logic stale_q;
  logic end_q;

  logic hdr_fail_q;
  logic misroute_q;
  logic hunt_word_q;
  logic overrun_q;

  assign rx_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      word_valid_q <= 1'b0;
      abandon_q <= 1'b1;
    end else begin
      ready_q <= 1'b1;
      word_valid_q <= rx_valid_i && ready_q && link_up_i;
      abandon_q <= !link_up_i;
    end
  end

  // Port word register. The gates here take the free-running clock and the
  // link clock enable, so that no clock gate is fed by another one.
  logic [LINK_W-1:0] word_d;
  logic word_en;
  logic word_clk;

  assign word_en = (clk_en_i && rx_valid_i && ready_q && link_up_i) || !rst_ni;
  assign word_d  = (rx_valid_i && ready_q && link_up_i) ? rx_data_i : word_q;

  lfa_clk_gate u_word_gate (
      .clk_i    (free_clk_i),
      .en_i     (word_en),
      .test_en_i(1'b0),
      .gclk_o   (word_clk)
  );

  always_ff @(posedge word_clk) begin
    word_q <= word_d;
  end

  // Header candidate: the previous word and the low half of this one
  logic [HDR_W-1:0] hdr;
  // Each view uses only its own fields, and reserved bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_data_t hdr_data;
  hdr_vs_t hdr_vs;
  hdr_grant_t hdr_grant;
  hdr_link_t hdr_link;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr = {word_q[HDR_W-LINK_W-1:0], prev_q};
  assign hdr_data = hdr;
  assign hdr_vs = hdr;
  assign hdr_grant = hdr;
  assign hdr_link = hdr;

  logic hdr_good;
  logic is_data;
  logic is_e2e;
  logic is_init;
  class_t hdr_class;
  logic [COST_W-1:0] hdr_cost;
  ring_ptr_t hdr_rows;
  logic [8:0] need;
  logic fits;
  logic dest_ok;
  logic ready_now;
  disp_e hdr_disp;

  assign hdr_good = hdr_check_ok(hdr) && (hdr_data.ctype <= CT_LINK_INIT_ACK);
  assign is_data = hdr_data.ctype == CT_DATA;
  assign is_e2e = (hdr_data.ctype == CT_VOQ_STATE) || (hdr_data.ctype == CT_GRANT);
  assign is_init = (hdr_data.ctype == CT_LINK_INIT) || (hdr_data.ctype == CT_LINK_INIT_ACK);
  assign hdr_class = is_data ? hdr_data.cls : class_t'(NUM_CLASSES - 1);
  assign hdr_cost = is_data ? data_cost(hdr_data.len_m1[7:4]) : COST_W'(1);
  assign hdr_rows = is_data ? data_rows(hdr_data.len_m1) : '0;
  // Commits are at least two words apart, so the counts seen here already
  // include the cell before
  assign need = occupancy_i[hdr_class] + 9'(hdr_cost);
  assign fits = (need <= 9'(alloc_i[hdr_class])) && (hdr_rows <= ring_free_i) && desc_free_i;
  assign dest_ok = hdr_data.dst[NODE_W-1:0] == node_id_i;
  assign ready_now = link_ready_i && !link_clear_i;

  // Data cells for us go on to rob also while the block is disabled. No peer
  // is synchronised then, so rob drops them and counts RX_RESTART_DROP.
  always_comb begin
    if (is_init) begin
      hdr_disp = DISP_INIT;
    end else if (is_data || is_e2e) begin
      if (!ready_now) begin
        hdr_disp = DISP_SILENT;
      end else if (!dest_ok || (!enable_i && is_e2e)) begin
        hdr_disp = DISP_RETURN;
      end else if (!fits) begin
        hdr_disp = DISP_OVERRUN;
      end else begin
        hdr_disp = DISP_BUFFER;
      end
    end else begin
      hdr_disp = ready_now ? DISP_LOCAL : DISP_SILENT;
    end
  end

  // Descriptor of a buffered cell
  data_desc_t data_desc;
  vs_msg_t vs_msg;
  grant_msg_t grant_msg;
  lrx_desc_t hdr_desc;

  always_comb begin
    data_desc.start = commit_ptr_q;
    data_desc.hdr.src = hdr_data.src[NODE_W-1:0];
    data_desc.hdr.cls = hdr_data.cls;
    data_desc.hdr.epoch = hdr_data.epoch;
    data_desc.hdr.seq = hdr_data.seq;
    data_desc.hdr.len_m1 = hdr_data.len_m1;
    data_desc.hdr.first = hdr_data.first;
    data_desc.hdr.last = hdr_data.last;
    data_desc.hdr.aborted = hdr_data.aborted;

    vs_msg.peer = hdr_vs.src[NODE_W-1:0];
    vs_msg.cls = hdr_vs.cls;
    vs_msg.epoch = hdr_vs.epoch;
    vs_msg.sent = hdr_vs.sent;
    vs_msg.demand = hdr_vs.demand;
    vs_msg.skip = hdr_vs.skip;
    vs_msg.restart = hdr_vs.restart;

    grant_msg.peer = hdr_grant.src[NODE_W-1:0];
    grant_msg.cls = hdr_grant.cls;
    grant_msg.epoch = hdr_grant.epoch;
    grant_msg.grant_edge = hdr_grant.grant_edge;
    grant_msg.sent_edge = hdr_grant.sent_edge;
    grant_msg.restart = hdr_grant.restart;
    grant_msg.restart_ack = hdr_grant.restart_ack;

    if (is_data) begin
      hdr_desc.kind = DK_DATA;
      hdr_desc.body = DESC_BODY_W'(data_desc);
    end else if (hdr_data.ctype == CT_VOQ_STATE) begin
      hdr_desc.kind = DK_VS;
      hdr_desc.body = DESC_BODY_W'(vs_msg);
    end else begin
      hdr_desc.kind = DK_GRANT;
      hdr_desc.body = DESC_BODY_W'(grant_msg);
    end
  end

  // CRC-32 of this word alone and chained onto the running value
  logic [31:0] crc_single;
  logic [31:0] crc_chain;

  assign crc_single = crc64_step(CRC32_INIT, word_q);
  assign crc_chain  = crc64_step((state_q == FR_BODY) ? crc_q : prev_crc_q, word_q);

  // Payload realignment and row assembly
  logic [LINK_W-1:0] payload_word;
  logic last_word;
  logic row_write;
  logic [WORDS_PER_ROW-1:0][LINK_W-1:0] row_data;

  assign payload_word = {word_q[31:0], prev_q[LINK_W-1:32]};
  assign last_word = words_left_q == 6'd1;
  assign row_write = word_valid_q && (state_q == FR_BODY) && (disp_q == DISP_BUFFER) &&
      ((slot_q == ROW_SLOT_W'(WORDS_PER_ROW - 1)) || last_word);

  always_comb begin
    row_data = row_q;
    row_data[slot_q] = payload_word;
  end

  assign ram_we_o = row_write;
  assign ram_waddr_o = wptr_q[RING_AW-1:0];
  assign ram_wdata_o = row_data;

  // Framing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FR_HDR0;
      hunting_q <= 1'b0;
      end_q <= 1'b0;
      words_left_q <= '0;
      slot_q <= '0;
      wptr_q <= '0;
      disp_q <= DISP_SILENT;
      stale_q <= 1'b0;
      hdr_fail_q <= 1'b0;
      hunt_word_q <= 1'b0;
      overrun_q <= 1'b0;
      misroute_q <= 1'b0;
    end else begin
      end_q <= 1'b0;
      hdr_fail_q <= 1'b0;
      hunt_word_q <= 1'b0;
      overrun_q <= 1'b0;
      if (link_clear_i) begin
        stale_q <= 1'b1;
      end

      if (abandon_q) begin
        state_q   <= FR_HDR0;
        hunting_q <= 1'b0;
      end else if (word_valid_q) begin
        unique case (state_q)
          FR_HDR0: begin
            state_q <= FR_HDR1;
          end
          FR_HDR1: begin
            if (hdr_good) begin
              hunting_q <= 1'b0;
              disp_q <= hdr_disp;
              overrun_q <= hdr_disp == DISP_OVERRUN;
              misroute_q <= (is_data || is_e2e) && ready_now && !dest_ok;
              // Restarting at the committed row also drops the rows of a failed cell
              wptr_q <= commit_ptr_q;
              slot_q <= '0;
              stale_q <= 1'b0;
              if (is_data) begin
                words_left_q <= {hdr_data.len_m1[7:4], 1'b0} + 6'd2;
                state_q <= FR_BODY;
              end else begin
                end_q   <= 1'b1;
                state_q <= FR_HDR0;
              end
            end else if (prev_q != FILL_WORD) begin
              hunting_q   <= 1'b1;
              hdr_fail_q  <= !hunting_q;
              hunt_word_q <= 1'b1;
            end
          end
          FR_BODY: begin
            words_left_q <= words_left_q - 6'd1;
            slot_q <= slot_q + ROW_SLOT_W'(1);
            if (row_write) begin
              wptr_q <= wptr_q + ring_ptr_t'(1);
            end
            if (last_word) begin
              end_q   <= 1'b1;
              state_q <= FR_HDR0;
            end
          end
          default: begin
            state_q <= FR_HDR0;
          end
        endcase
      end
    end
  end

  // Datapath registers, no reset needed
  logic [LINK_W-1:0] prev_d;
  logic [31:0] prev_crc_d;
  logic [31:0] crc_d;
  logic [WORDS_PER_ROW-1:0][LINK_W-1:0] row_d;
  ctype_e ctype_d;
  class_t class_d;
  logic [COST_W-1:0] cost_d;
  lrx_desc_t desc_d;
  logic [NUM_CLASSES-1:0][LCNT_W-1:0] count_d;
  logic path_en;
  logic path_clk;

  always_comb begin
    prev_d = prev_q;
    prev_crc_d = prev_crc_q;
    crc_d = crc_q;
    row_d = row_q;
    ctype_d = ctype_q;
    class_d = class_q;
    cost_d = cost_q;
    desc_d = desc_q;
    count_d = count_q;
    if (word_valid_q && !abandon_q) begin
      prev_d = word_q;
      if (state_q == FR_BODY) begin
        crc_d = crc_chain;
        row_d[slot_q] = payload_word;
      end else begin
        prev_crc_d = crc_single;
      end
      if (state_q == FR_HDR1 && hdr_good) begin
        crc_d   = crc_chain;
        ctype_d = hdr_data.ctype;
        class_d = hdr_class;
        cost_d  = hdr_cost;
        desc_d  = hdr_desc;
        count_d = hdr_link.count;
      end
    end
  end

  assign path_en = (clk_en_i && word_valid_q && !abandon_q) || !rst_ni;

  lfa_clk_gate u_path_gate (
      .clk_i    (free_clk_i),
      .en_i     (path_en),
      .test_en_i(1'b0),
      .gclk_o   (path_clk)
  );

  always_ff @(posedge path_clk) begin
    prev_q <= prev_d;
    prev_crc_q <= prev_crc_d;
    crc_q <= crc_d;
    row_q <= row_d;
    ctype_q <= ctype_d;
    class_q <= class_d;
    cost_q <= cost_d;
    desc_q <= desc_d;
    count_q <= count_d;
  end

  // Commit, one cycle after the last word
  logic crc_pass;
  logic commit_ok;

  assign crc_pass  = crc_q == CRC32_RESIDUE;
  assign commit_ok = end_q && crc_pass && link_ready_i && !stale_q && !link_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q <= '0;
    end else if (commit_ok && disp_q == DISP_BUFFER && ctype_q == CT_DATA) begin
      commit_ptr_q <= wptr_q;
    end
  end

  assign commit_ptr_o = commit_ptr_q;
  assign push_o = commit_ok && (disp_q == DISP_BUFFER);
  assign push_desc_o = desc_q;
  assign account_o = commit_ok && ((disp_q == DISP_BUFFER) || (disp_q == DISP_RETURN));
  assign account_class_o = class_q;
  assign account_cost_o = cost_q;
  assign account_buffered_o = disp_q == DISP_BUFFER;
  assign msg_valid_o = end_q && crc_pass &&
      ((disp_q == DISP_INIT) || (commit_ok && (disp_q == DISP_LOCAL)));
  assign msg_o.ctype = ctype_q;
  assign msg_o.count = count_q;
  assign sync_o = commit_ok && (disp_q == DISP_LOCAL) && (ctype_q == CT_LINK_SYNC);
  assign sync_count_o = count_q;

  // A cell for another node counts once its CRC has passed
  assign hdr_fail_o = hdr_fail_q || (commit_ok && misroute_q);
  assign hunt_word_o = hunt_word_q;
  assign overrun_o = overrun_q;
  assign crc_fail_o = end_q && !crc_pass;
  assign link_init_o = msg_valid_o && (ctype_q == CT_LINK_INIT);

  // Allocation of the class at the buffering decision. LINK_ALLOC may move
  // while a disabled adapter still receives, so the commit is checked against
  // the value that admitted the cell.
`ifndef SYNTHESIS
  logic [7:0] admit_alloc_q;

  always_ff @(posedge clk_i) begin
    if (word_valid_q && !abandon_q && state_q == FR_HDR1 && hdr_good) begin
      admit_alloc_q <= alloc_i[hdr_class];
    end
  end

  `LFA_ASSERT(a_class_within_alloc,
              !push_o || (10'(occupancy_i[class_q]) + 10'(cost_q) <= 10'(admit_alloc_q)), clk_i,
              rst_ni)
`endif
  `LFA_ASSERT(a_hdr_check_matches_pkg, hdr_check_ok(hdr) == hdr_ok(hdr), clk_i, rst_ni)
  `LFA_ASSERT(a_crc_matches_pkg, crc_chain == crc32_upd64(
              (state_q == FR_BODY) ? crc_q : prev_crc_q, word_q), clk_i, rst_ni)
  `LFA_ASSERT(a_state_legal, state_q != 2'd3, clk_i, rst_ni)
  `LFA_ASSERT(a_body_length, (state_q != FR_BODY) || (words_left_q != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_row_in_ring, !ram_we_o || ((wptr_q - commit_ptr_q) < ring_ptr_t'(RING_ROWS)),
              clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_commit_gap, end_q, !end_q, clk_i, rst_ni)
  `LFA_ASSERT(a_push_fits,
              !push_o || (ctype_q != CT_DATA) || ((wptr_q - commit_ptr_q) <= ring_free_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_word_gate, !word_en |-> word_d == word_q, clk_i, rst_ni)
  `LFA_ASSERT(
      a_path_gate,
      !path_en |-> {prev_d, prev_crc_d, crc_d, row_d, ctype_d, class_d, cost_d, desc_d, count_d} == {prev_q, prev_crc_q, crc_q, row_q, ctype_q, class_q, cost_q, desc_q, count_q},
      clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_ready_known, rx_ready_o, clk_i, rst_ni)
  `LFA_COVER(c_hunt_lock, hunting_q && word_valid_q && state_q == FR_HDR1 && hdr_good, clk_i,
             rst_ni)
  `LFA_COVER(c_overrun, overrun_q, clk_i, rst_ni)
  `LFA_COVER(c_misroute, commit_ok && misroute_q, clk_i, rst_ni)
  `LFA_ASSERT(a_one_hdr_fail, !(hdr_fail_q && commit_ok && misroute_q), clk_i, rst_ni)
  `LFA_ASSERT(a_misroute_returns, (commit_ok && misroute_q) |-> (disp_q == DISP_RETURN), clk_i,
              rst_ni)

endmodule
