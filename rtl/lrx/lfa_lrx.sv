// Link receive: per-link framing and buffers, write streams to rob, control fan-out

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
  logic [NUM_LINKS-1:0] rd_en;
  ring_row_t [WR_STREAMS-1:0] rd_addr;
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
        .rd_en_i     (rd_en[link]),
        .rd_addr_i   (rd_addr[link/LINKS_PER_STREAM]),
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

  // Write streams, links of one group always share a stream
  for (genvar stream = 0; stream < WR_STREAMS; stream++) begin : g_stream
    localparam int unsigned BASE = stream * LINKS_PER_STREAM;

    lfa_lrx_stream #(
        .LINKS(LINKS_PER_STREAM)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .head_valid_i(head_valid[BASE+:LINKS_PER_STREAM]),
        .head_i      (head[BASE+:LINKS_PER_STREAM]),
        .pop_o       (data_pop[BASE+:LINKS_PER_STREAM]),
        .release_o   (release_cell[BASE+:LINKS_PER_STREAM]),
        .rd_en_o     (rd_en[BASE+:LINKS_PER_STREAM]),
        .rd_addr_o   (rd_addr[stream]),
        .rd_data_i   (rd_data[BASE+:LINKS_PER_STREAM]),
        .valid_o     (rxs_valid_o[stream]),
        .ready_i     (rxs_ready_i[stream]),
        .sop_o       (rxs_sop_o[stream]),
        .eop_o       (rxs_eop_o[stream]),
        .hdr_o       (rxs_hdr_o[stream]),
        .data_o      (rxs_data_o[stream])
    );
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
  end
  `LFA_ASSERT_KNOWN(a_rx_ready_known, rx_ready_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_link_msg_valid_known, link_msg_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_evt_known, evt_o, clk_i, rst_ni)

endmodule
