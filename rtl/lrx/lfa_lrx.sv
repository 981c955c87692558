// Link receive: per-link framing and buffers, write streams to rob, control fan-out.
// One cell a cycle is picked from the queue heads of all links, class 3 first, and
// goes to any stream that is free. Class 3 data cells have their own queue in each
// link and take the link's read port from a lower cell, and a long lower cell waits
// while the other stream is far from its end, so class 3 finds a stream within two
// cycles.

`include "lfa_assert.svh"

module lfa_lrx
  import lfa_pkg::*;
  import lfa_lrx_pkg::*;
(
    input  logic                                                     clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    // lrx reads only enable, node_id and link_alloc
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // fabric receive
    input  logic       [ NUM_LINKS-1:0]                              link_up_i,
    input  logic       [ NUM_LINKS-1:0]                              rx_valid_i,
    output logic       [ NUM_LINKS-1:0]                              rx_ready_o,
    input  logic       [ NUM_LINKS-1:0][     LINK_W-1:0]             rx_data_i,
    // link state from ltx, link-local cells and receive credit to ltx
    input  logic       [ NUM_LINKS-1:0]                              link_clear_i,
    input  logic       [ NUM_LINKS-1:0]                              link_ready_i,
    output logic       [ NUM_LINKS-1:0]                              link_msg_valid_o,
    output link_msg_t  [ NUM_LINKS-1:0]                              link_msg_o,
    output logic       [ NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_o,
    // data cells to rob
    output logic       [WR_STREAMS-1:0]                              rxs_valid_o,
    input  logic       [WR_STREAMS-1:0]                              rxs_ready_i,
    output logic       [WR_STREAMS-1:0]                              rxs_sop_o,
    output logic       [WR_STREAMS-1:0]                              rxs_eop_o,
    output rx_cell_t   [WR_STREAMS-1:0]                              rxs_hdr_o,
    output logic       [WR_STREAMS-1:0][     HOST_W-1:0]             rxs_data_o,
    // end-to-end control cells
    output logic                                                     grant_valid_o,
    input  logic                                                     grant_ready_i,
    output grant_msg_t                                               grant_o,
    output logic                                                     vs_valid_o,
    input  logic                                                     vs_ready_i,
    output vs_msg_t                                                  vs_o,
    output lrx_evt_t                                                 evt_o
);

  logic [NUM_LINKS-1:0] head_valid;
  lrx_desc_t [NUM_LINKS-1:0] head;
  logic [NUM_LINKS-1:0] data_pop;
  logic [NUM_LINKS-1:0] vs_pop;
  logic [NUM_LINKS-1:0] grant_pop;
  logic [NUM_LINKS-1:0] release_cell;
  logic [NUM_LINKS-1:0] c3_valid;
  data_desc_t [NUM_LINKS-1:0] c3_head;
  logic [NUM_LINKS-1:0] c3_pop;
  logic [NUM_LINKS-1:0] c3_release;
  logic [NUM_LINKS-1:0] rd_en;
  ring_row_t [NUM_LINKS-1:0] rd_addr;
  logic [NUM_LINKS-1:0][HOST_W-1:0] rd_data;

  // Receive links
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    lfa_lrx_link u_link (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    (cfg_i.enable),
        .node_id_i   (cfg_i.node_id),
        .alloc_i     (cfg_i.link_alloc),
        .link_up_i   (link_up_i[link]),
        .rx_valid_i  (rx_valid_i[link]),
        .rx_ready_o  (rx_ready_o[link]),
        .rx_data_i   (rx_data_i[link]),
        .link_clear_i(link_clear_i[link]),
        .link_ready_i(link_ready_i[link]),
        .head_valid_o(head_valid[link]),
        .head_o      (head[link]),
        .pop_i       (data_pop[link] || vs_pop[link] || grant_pop[link]),
        .release_i   (release_cell[link]),
        .c3_valid_o  (c3_valid[link]),
        .c3_head_o   (c3_head[link]),
        .c3_pop_i    (c3_pop[link]),
        .c3_release_i(c3_release[link]),
        .rd_en_i     (rd_en[link]),
        .rd_addr_i   (rd_addr[link]),
        .rd_data_o   (rd_data[link]),
        .msg_valid_o (link_msg_valid_o[link]),
        .msg_o       (link_msg_o[link]),
        .rx_limit_o  (rx_limit_o[link]),
        .hdr_fail_o  (evt_o.hdr_fail[link]),
        .hunt_word_o (evt_o.hunt_word[link]),
        .crc_fail_o  (evt_o.crc_fail[link]),
        .overrun_o   (evt_o.overrun[link]),
        .link_init_o (evt_o.link_init[link])
    );
  end

  // Cell picker
  logic [WR_STREAMS-1:0] stream_free;
  logic [WR_STREAMS-1:0] stream_near;
  logic [WR_STREAMS-1:0] stream_hold;
  logic [WR_STREAMS-1:0] stream_top;
  logic [WR_STREAMS-1:0][LINK_IDX_W-1:0] stream_link;
  logic [WR_STREAMS-1:0] stream_want;
  logic [WR_STREAMS-1:0] stream_yield;
  logic [WR_STREAMS-1:0] stream_take;
  logic [WR_STREAMS-1:0][NUM_LINKS-1:0] stream_rd_en;
  logic [WR_STREAMS-1:0][NUM_LINKS-1:0] stream_release;
  ring_row_t [WR_STREAMS-1:0] stream_rd_addr;

  logic [NUM_LINKS-1:0] link_busy;
  logic [NUM_LINKS-1:0] link_top_busy;
  // The picker reads only the length of each main head
  // verilator lint_off UNUSEDSIGNAL
  data_desc_t [NUM_LINKS-1:0] link_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_LINKS-1:0] link_short;
  logic [NUM_LINKS-1:0] eligible;
  logic [NUM_LINKS-1:0] later;
  logic [NUM_LINKS-1:0] in_order;
  logic [NUM_LINKS-1:0] top_ready;
  logic [NUM_LINKS-1:0] top_short;
  logic [NUM_LINKS-1:0] top_later;
  logic [NUM_LINKS-1:0] top_eligible;
  logic [NUM_LINKS-1:0] top_grant;
  logic [NUM_LINKS-1:0] low_grant;
  logic [LINK_IDX_W-1:0] top_idx;
  logic [LINK_IDX_W-1:0] low_idx;
  logic [LINK_IDX_W-1:0] pick_link;
  logic top_any;
  logic low_any;
  logic stream_any;
  logic target;
  logic lower_room;
  logic pick;
  data_desc_t pick_desc;

  if (WR_STREAMS != 2) begin : g_bad_streams
    $error("lfa_lrx: the picker serves exactly two streams");
  end

  always_comb begin
    link_busy = '0;
    link_top_busy = '0;
    for (int s = 0; s < WR_STREAMS; s++) begin
      if (stream_hold[s]) begin
        link_busy[stream_link[s]] = 1'b1;
      end
      if (stream_hold[s] && stream_top[s]) begin
        link_top_busy[stream_link[s]] = 1'b1;
      end
    end
  end

  // A lower cell longer than NEAR_BEATS needs the other stream near its end
  assign stream_any = |stream_free;
  assign target = !stream_free[0];
  assign lower_room = stream_near[!target];

  // Main heads wait for an idle link, class 3 heads only for other class 3 cells
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_desc[link] = data_desc_t'(head[link].body[DATA_DESC_W-1:0]);
      link_short[link] = (link_desc[link].hdr.len_m1 >> BEAT_SHIFT) < LEN_W'(NEAR_BEATS);
      eligible[link] = head_valid[link] && (head[link].kind == DK_DATA) && !link_busy[link]
          && (link_short[link] || lower_room);
      top_short[link] = (c3_head[link].hdr.len_m1 >> BEAT_SHIFT) < LEN_W'(NEAR_BEATS);
    end
  end

  assign top_ready = c3_valid & ~link_top_busy;

  // Short cells of one context in sequence order, because the switch can deliver
  // several cells of a flow in one cycle and the egress waits for the lowest. Long
  // cells keep the round robin, which held class 3 back less under class 0 load on
  // two links. The plain compare is a total order, so some head always stays
  // eligible. It gets the order wrong only at the wrap of the sequence number.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      later[link] = 1'b0;
      top_later[link] = 1'b0;
      for (int other = 0; other < NUM_LINKS; other++) begin
        if (other != link && eligible[other] && link_short[link] && link_short[other]
            && link_desc[other].hdr.src == link_desc[link].hdr.src
            && link_desc[other].hdr.cls == link_desc[link].hdr.cls
            && link_desc[other].hdr.seq < link_desc[link].hdr.seq) begin
          later[link] = 1'b1;
        end
        if (other != link && top_ready[other] && top_short[link] && top_short[other]
            && c3_head[other].hdr.src == c3_head[link].hdr.src
            && c3_head[other].hdr.seq < c3_head[link].hdr.seq) begin
          top_later[link] = 1'b1;
        end
      end
    end
  end

  assign in_order = eligible & ~later;
  assign top_eligible = top_ready & ~top_later;

  lfa_lrx_arb #(
      .N(NUM_LINKS)
  ) u_top_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (top_eligible),
      .take_i(pick && top_any),
      .gnt_o (top_grant),
      .idx_o (top_idx),
      .any_o (top_any)
  );

  lfa_lrx_arb #(
      .N(NUM_LINKS)
  ) u_low_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (in_order),
      .take_i(pick && !top_any),
      .gnt_o (low_grant),
      .idx_o (low_idx),
      .any_o (low_any)
  );

  assign pick = stream_any && (top_any || low_any);
  assign pick_link = top_any ? top_idx : low_idx;
  assign pick_desc = top_any ? c3_head[top_idx] : link_desc[low_idx];
  assign data_pop = (pick && !top_any) ? low_grant : '0;
  assign c3_pop = (pick && top_any) ? top_grant : '0;

  // A class 3 read takes the port of its link from the other stream
  always_comb begin
    for (int s = 0; s < WR_STREAMS; s++) begin
      stream_yield[s] = !stream_top[s] && stream_top[1-s] && stream_want[1-s] &&
          (stream_link[1-s] == stream_link[s]);
    end
  end

  // Write streams
  for (genvar stream = 0; stream < WR_STREAMS; stream++) begin : g_stream
    assign stream_take[stream] = pick && (target == 1'(stream));

    lfa_lrx_stream u_stream (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .take_i     (stream_take[stream]),
        .take_link_i(pick_link),
        .take_desc_i(pick_desc),
        .free_o     (stream_free[stream]),
        .near_o     (stream_near[stream]),
        .hold_o     (stream_hold[stream]),
        .top_o      (stream_top[stream]),
        .link_o     (stream_link[stream]),
        .want_o     (stream_want[stream]),
        .yield_i    (stream_yield[stream]),
        .release_o  (stream_release[stream]),
        .rd_en_o    (stream_rd_en[stream]),
        .rd_addr_o  (stream_rd_addr[stream]),
        .rd_data_i  (rd_data),
        .valid_o    (rxs_valid_o[stream]),
        .ready_i    (rxs_ready_i[stream]),
        .sop_o      (rxs_sop_o[stream]),
        .eop_o      (rxs_eop_o[stream]),
        .hdr_o      (rxs_hdr_o[stream]),
        .data_o     (rxs_data_o[stream])
    );
  end

  // Link buffer reads, one stream per link at a time
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      rd_en[link] = stream_rd_en[0][link] || stream_rd_en[1][link];
      release_cell[link] = (stream_release[0][link] && !stream_top[0]) ||
          (stream_release[1][link] && !stream_top[1]);
      c3_release[link] = (stream_release[0][link] && stream_top[0]) ||
          (stream_release[1][link] && stream_top[1]);
      rd_addr[link] = stream_rd_en[1][link] ? stream_rd_addr[1] : stream_rd_addr[0];
    end
  end

  // GRANT to icred, VOQ_STATE to egrant
  logic [GRANT_W-1:0] grant_body;
  logic [VS_W-1:0] vs_body;

  lfa_lrx_ctrl #(
      .KIND (DK_GRANT),
      .OUT_W(GRANT_W)
  ) u_grant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(head_valid),
      .head_i      (head),
      .pop_o       (grant_pop),
      .valid_o     (grant_valid_o),
      .ready_i     (grant_ready_i),
      .body_o      (grant_body)
  );

  lfa_lrx_ctrl #(
      .KIND (DK_VS),
      .OUT_W(VS_W)
  ) u_vs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(head_valid),
      .head_i      (head),
      .pop_o       (vs_pop),
      .valid_o     (vs_valid_o),
      .ready_i     (vs_ready_i),
      .body_o      (vs_body)
  );

  assign grant_o = grant_msg_t'(grant_body);
  assign vs_o = vs_msg_t'(vs_body);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_pop_check
    `LFA_ASSERT(a_single_consumer, $onehot0({data_pop[link], vs_pop[link], grant_pop[link]}), clk_i,
                rst_ni)
    `LFA_ASSERT(a_one_reader, !(stream_rd_en[0][link] && stream_rd_en[1][link]), clk_i, rst_ni)
  end
  `LFA_ASSERT(a_pop_onehot, $onehot0(data_pop | c3_pop), clk_i, rst_ni)
  `LFA_ASSERT(a_pick_not_busy,
              !pick || (top_any ? !link_top_busy[pick_link] : !link_busy[pick_link]), clk_i, rst_ni)
  `LFA_ASSERT(a_pick_progress, (eligible == '0) || (in_order != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_top_progress, (top_ready == '0) || (top_eligible != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_top_first, !(pick && (top_eligible != '0)) || pick_desc.hdr.cls == 2'd3, clk_i,
              rst_ni)
  `LFA_ASSERT(
      a_one_top_per_link,
      !(stream_hold[0] && stream_hold[1] && stream_top[0] && stream_top[1]) || (stream_link[0] != stream_link[1]),
      clk_i, rst_ni)
  // A stream stays within NEAR_BEATS of its end while the other one holds a long lower cell
  `LFA_ASSERT(a_stream_near, !(stream_hold[0] && stream_hold[1]) || (|stream_near) || (|stream_top),
              clk_i, rst_ni)
  `LFA_COVER(c_both_streams_long, stream_take[1] && stream_hold[0] && !link_short[pick_link],
             clk_i, rst_ni)
  `LFA_COVER(c_top_passes_lower, pick && top_any && (eligible != '0), clk_i, rst_ni)
  `LFA_COVER(c_top_takes_port, |stream_yield, clk_i, rst_ni)
  `LFA_COVER(c_flow_in_order, pick && (later != '0), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_rx_ready_known, rx_ready_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_link_msg_valid_known, link_msg_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_evt_known, evt_o, clk_i, rst_ni)

endmodule
