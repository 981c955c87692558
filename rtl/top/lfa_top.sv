// Lydd-FA top level: host AXI4-Stream ports, fabric links and the APB register port

module lfa_top
  import lfa_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // host ingress
    input  logic                                  s_axis_tvalid_i,
    output logic                                  s_axis_tready_o,
    input  logic [        HOST_W-1:0]             s_axis_tdata_i,
    input  logic [        KEEP_W-1:0]             s_axis_tkeep_i,
    input  logic                                  s_axis_tlast_i,
    input  logic [       CLASS_W-1:0]             s_axis_tid_i,
    input  logic [        NODE_W-1:0]             s_axis_tdest_i,
    input  logic [       CLASS_W-1:0]             s_axis_tuser_i,
    // host egress
    output logic                                  m_axis_tvalid_o,
    input  logic                                  m_axis_tready_i,
    output logic [        HOST_W-1:0]             m_axis_tdata_o,
    output logic [        KEEP_W-1:0]             m_axis_tkeep_o,
    output logic                                  m_axis_tlast_o,
    output logic [CLASS_W+NODE_W-1:0]             m_axis_tid_o,
    output logic [        NODE_W-1:0]             m_axis_tdest_o,
    output logic [         CLASS_W:0]             m_axis_tuser_o,
    // fabric links
    input  logic [     NUM_LINKS-1:0]             link_up_i,
    output logic [     NUM_LINKS-1:0]             link_tx_valid_o,
    input  logic [     NUM_LINKS-1:0]             link_tx_ready_i,
    output logic [     NUM_LINKS-1:0][LINK_W-1:0] link_tx_data_o,
    input  logic [     NUM_LINKS-1:0]             link_rx_valid_i,
    output logic [     NUM_LINKS-1:0]             link_rx_ready_o,
    input  logic [     NUM_LINKS-1:0][LINK_W-1:0] link_rx_data_i,
    // APB4 control
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic [    APB_ADDR_W-1:0]             paddr_i,
    input  logic [              31:0]             pwdata_i,
    input  logic [               3:0]             pstrb_i,
    input  logic [               2:0]             pprot_i,
    output logic [              31:0]             prdata_o,
    output logic                                  pready_o,
    output logic                                  pslverr_o,
    output logic                                  irq_o
);

  logic rst_n;
  cfg_t cfg;

  // seg and ibuf
  logic free_valid;
  islot_t free_slot;
  logic free_take;
  class_t free_class;
  logic [NUM_CLASSES-1:0] reserve_room;
  logic shared_room;
  logic [NUM_CLASSES-1:0] class_over;
  logic [NUM_CLASSES-1:0] class_full;
  logic [NUM_VOQ-1:0] voq_over;
  logic wr_valid;
  islot_t wr_slot;
  logic [BEAT_IDX_W-1:0] wr_beat;
  logic [HOST_W-1:0] wr_data;
  logic enq_valid;
  voq_t enq_voq;
  cell_desc_t enq_desc;

  // ibuf and icred
  logic [NUM_VOQ-1:0] nonempty;
  logic deq_req_valid;
  voq_t deq_req_voq;
  logic deq_rsp_valid;
  voq_t deq_rsp_voq;
  cell_desc_t deq_rsp_desc;
  logic rel_valid;
  islot_t rel_slot;
  class_t rel_class;
  logic flush_valid;
  voq_t flush_voq;
  logic flush_ready;
  logic flush_done;
  logic [IBUF_CNT_W-1:0] flush_count;

  // icred and ltx
  logic [NUM_CLASSES-1:0] class_ok;
  logic tx_cell_valid;
  logic tx_cell_ready;
  tx_cell_t tx_cell;
  logic tx_c3_valid;
  logic tx_c3_ready;
  tx_cell_t tx_c3;
  logic vs_tx_valid;
  logic vs_tx_ready;
  vs_msg_t vs_tx;

  // ltx and ibuf read streams
  logic [RD_STREAMS-1:0] rd_valid;
  logic [RD_STREAMS-1:0] rd_ready;
  islot_t [RD_STREAMS-1:0] rd_slot;
  logic [RD_STREAMS-1:0][BEAT_IDX_W-1:0] rd_beat;
  logic [RD_STREAMS-1:0] rd_last;
  class_t [RD_STREAMS-1:0] rd_class;
  logic [RD_STREAMS-1:0] rd_data_valid;
  logic [RD_STREAMS-1:0][HOST_W-1:0] rd_data;

  // ltx and lrx
  logic [NUM_LINKS-1:0] link_msg_valid;
  link_msg_t [NUM_LINKS-1:0] link_msg;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit;
  logic [NUM_LINKS-1:0] link_clear;
  logic [NUM_LINKS-1:0] link_ready;

  // lrx to rob, icred and egrant
  logic [WR_STREAMS-1:0] rxs_valid;
  logic [WR_STREAMS-1:0] rxs_ready;
  logic [WR_STREAMS-1:0] rxs_sop;
  logic [WR_STREAMS-1:0] rxs_eop;
  rx_cell_t [WR_STREAMS-1:0] rxs_hdr;
  logic [WR_STREAMS-1:0][HOST_W-1:0] rxs_data;
  logic grant_rx_valid;
  logic grant_rx_ready;
  grant_msg_t grant_rx;
  logic vs_rx_valid;
  logic vs_rx_ready;
  vs_msg_t vs_rx;

  // egrant and rob, egrant and ltx
  logic grant_tx_valid;
  logic grant_tx_ready;
  grant_msg_t grant_tx;
  logic alloc_valid;
  chunk_alloc_t alloc;
  logic chunk_pass_valid;
  ctx_t chunk_pass_ctx;
  logic chunk_free_valid;
  chunk_free_t chunk_free;
  logic edge_valid;
  rob_edge_t rob_edge;
  logic rob_flush_valid;
  node_t rob_flush_src;
  logic rob_flush_done;
  epoch_t [NUM_NODES-1:0] peer_epoch;
  logic [NUM_NODES-1:0] rx_peer_sync;
  logic [NUM_NODES-1:0] tx_peer_sync;
  logic [NUM_CLASSES-1:0] owner_valid;
  node_t [NUM_CLASSES-1:0] owner_node;

  // events
  seg_evt_t seg_evt;
  icred_evt_t icred_evt;
  lrx_evt_t lrx_evt;
  rob_evt_t rob_evt;
  egrant_evt_t egrant_evt;
  ltx_evt_t ltx_evt;

  // Link parking
  logic [NUM_LINKS-1:0] park_req;
  logic [NUM_LINKS-1:0] link_parked;
  logic [NUM_LINKS-1:0] link_usable;
  logic cell_wait;

  lfa_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  lfa_seg u_seg (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tid_i   (s_axis_tid_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .free_valid_i   (free_valid),
      .free_slot_i    (free_slot),
      .free_take_o    (free_take),
      .free_class_o   (free_class),
      .reserve_room_i (reserve_room),
      .shared_room_i  (shared_room),
      .class_over_i   (class_over),
      .class_full_i   (class_full),
      .voq_over_i     (voq_over),
      .wr_valid_o     (wr_valid),
      .wr_slot_o      (wr_slot),
      .wr_beat_o      (wr_beat),
      .wr_data_o      (wr_data),
      .enq_valid_o    (enq_valid),
      .enq_voq_o      (enq_voq),
      .enq_desc_o     (enq_desc),
      .evt_o          (seg_evt)
  );

  lfa_ibuf u_ibuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .free_valid_o   (free_valid),
      .free_slot_o    (free_slot),
      .free_take_i    (free_take),
      .free_class_i   (free_class),
      .reserve_i      (cfg.reserve),
      .class_shift_i  (cfg.class_shift),
      .voq_shift_i    (cfg.voq_shift),
      .reserve_room_o (reserve_room),
      .shared_room_o  (shared_room),
      .class_over_o   (class_over),
      .class_full_o   (class_full),
      .voq_over_o     (voq_over),
      .wr_valid_i     (wr_valid),
      .wr_slot_i      (wr_slot),
      .wr_beat_i      (wr_beat),
      .wr_data_i      (wr_data),
      .enq_valid_i    (enq_valid),
      .enq_voq_i      (enq_voq),
      .enq_desc_i     (enq_desc),
      .nonempty_o     (nonempty),
      .deq_valid_i    (deq_req_valid),
      .deq_voq_i      (deq_req_voq),
      .deq_valid_o    (deq_rsp_valid),
      .deq_voq_o      (deq_rsp_voq),
      .deq_desc_o     (deq_rsp_desc),
      .rel_valid_i    (rel_valid),
      .rel_slot_i     (rel_slot),
      .rel_class_i    (rel_class),
      .flush_valid_i  (flush_valid),
      .flush_voq_i    (flush_voq),
      .flush_ready_o  (flush_ready),
      .flush_done_o   (flush_done),
      .flush_count_o  (flush_count),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_slot_i      (rd_slot),
      .rd_beat_i      (rd_beat),
      .rd_last_i      (rd_last),
      .rd_class_i     (rd_class),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data)
  );

  lfa_icred u_icred (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .nonempty_i   (nonempty),
      .enq_valid_i  (enq_valid),
      .enq_voq_i    (enq_voq),
      .deq_valid_o  (deq_req_valid),
      .deq_voq_o    (deq_req_voq),
      .deq_valid_i  (deq_rsp_valid),
      .deq_voq_i    (deq_rsp_voq),
      .deq_desc_i   (deq_rsp_desc),
      .rel_valid_o  (rel_valid),
      .rel_slot_o   (rel_slot),
      .rel_class_o  (rel_class),
      .flush_valid_o(flush_valid),
      .flush_voq_o  (flush_voq),
      .flush_ready_i(flush_ready),
      .class_ok_i   (class_ok),
      .cell_valid_o (tx_cell_valid),
      .cell_ready_i (tx_cell_ready),
      .cell_o       (tx_cell),
      .c3_valid_o   (tx_c3_valid),
      .c3_ready_i   (tx_c3_ready),
      .c3_o         (tx_c3),
      .vs_valid_o   (vs_tx_valid),
      .vs_ready_i   (vs_tx_ready),
      .vs_o         (vs_tx),
      .grant_valid_i(grant_rx_valid),
      .grant_ready_o(grant_rx_ready),
      .grant_i      (grant_rx),
      .peer_sync_o  (tx_peer_sync),
      .evt_o        (icred_evt)
  );

  lfa_ltx u_ltx (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .link_up_i       (link_up_i),
      .tx_valid_o      (link_tx_valid_o),
      .tx_ready_i      (link_tx_ready_i),
      .tx_data_o       (link_tx_data_o),
      .class_ok_o      (class_ok),
      .cell_valid_i    (tx_cell_valid),
      .cell_ready_o    (tx_cell_ready),
      .cell_i          (tx_cell),
      .c3_valid_i      (tx_c3_valid),
      .c3_ready_o      (tx_c3_ready),
      .c3_i            (tx_c3),
      .vs_valid_i      (vs_tx_valid),
      .vs_ready_o      (vs_tx_ready),
      .vs_i            (vs_tx),
      .grant_valid_i   (grant_tx_valid),
      .grant_ready_o   (grant_tx_ready),
      .grant_i         (grant_tx),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_slot_o       (rd_slot),
      .rd_beat_o       (rd_beat),
      .rd_last_o       (rd_last),
      .rd_class_o      (rd_class),
      .rd_data_valid_i (rd_data_valid),
      .rd_data_i       (rd_data),
      .link_msg_valid_i(link_msg_valid),
      .link_msg_i      (link_msg),
      .rx_limit_i      (rx_limit),
      .link_clear_o    (link_clear),
      .link_ready_o    (link_ready),
      .park_req_i      (park_req),
      .link_parked_o   (link_parked),
      .link_usable_o   (link_usable),
      .evt_o           (ltx_evt)
  );

  lfa_lrx u_lrx (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .link_up_i       (link_up_i),
      .rx_valid_i      (link_rx_valid_i),
      .rx_ready_o      (link_rx_ready_o),
      .rx_data_i       (link_rx_data_i),
      .link_clear_i    (link_clear),
      .link_ready_i    (link_ready),
      .link_msg_valid_o(link_msg_valid),
      .link_msg_o      (link_msg),
      .rx_limit_o      (rx_limit),
      .rxs_valid_o     (rxs_valid),
      .rxs_ready_i     (rxs_ready),
      .rxs_sop_o       (rxs_sop),
      .rxs_eop_o       (rxs_eop),
      .rxs_hdr_o       (rxs_hdr),
      .rxs_data_o      (rxs_data),
      .grant_valid_o   (grant_rx_valid),
      .grant_ready_i   (grant_rx_ready),
      .grant_o         (grant_rx),
      .vs_valid_o      (vs_rx_valid),
      .vs_ready_i      (vs_rx_ready),
      .vs_o            (vs_rx),
      .evt_o           (lrx_evt)
  );

  lfa_rob u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .rxs_valid_i    (rxs_valid),
      .rxs_ready_o    (rxs_ready),
      .rxs_sop_i      (rxs_sop),
      .rxs_eop_i      (rxs_eop),
      .rxs_hdr_i      (rxs_hdr),
      .rxs_data_i     (rxs_data),
      .alloc_valid_i  (alloc_valid),
      .alloc_i        (alloc),
      .pass_valid_o   (chunk_pass_valid),
      .pass_ctx_o     (chunk_pass_ctx),
      .free_valid_o   (chunk_free_valid),
      .free_o         (chunk_free),
      .edge_valid_i   (edge_valid),
      .edge_i         (rob_edge),
      .flush_valid_i  (rob_flush_valid),
      .flush_src_i    (rob_flush_src),
      .flush_done_o   (rob_flush_done),
      .peer_epoch_i   (peer_epoch),
      .peer_sync_i    (rx_peer_sync),
      .owner_valid_o  (owner_valid),
      .owner_node_o   (owner_node),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tid_o   (m_axis_tid_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .evt_o          (rob_evt)
  );

  lfa_egrant u_egrant (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .vs_valid_i   (vs_rx_valid),
      .vs_ready_o   (vs_rx_ready),
      .vs_i         (vs_rx),
      .grant_valid_o(grant_tx_valid),
      .grant_ready_i(grant_tx_ready),
      .grant_o      (grant_tx),
      .alloc_valid_o(alloc_valid),
      .alloc_o      (alloc),
      .pass_valid_i (chunk_pass_valid),
      .pass_ctx_i   (chunk_pass_ctx),
      .free_valid_i (chunk_free_valid),
      .free_i       (chunk_free),
      .edge_valid_o (edge_valid),
      .edge_o       (rob_edge),
      .flush_valid_o(rob_flush_valid),
      .flush_src_o  (rob_flush_src),
      .flush_done_i (rob_flush_done),
      .peer_epoch_o (peer_epoch),
      .peer_sync_o  (rx_peer_sync),
      .owner_valid_i(owner_valid),
      .owner_node_i (owner_node),
      .evt_o        (egrant_evt)
  );

  lfa_pwr_csr u_pwr_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .cfg_o         (cfg),
      .link_up_i     (link_up_i),
      .link_ready_i  (link_ready),
      .tx_peer_sync_i(tx_peer_sync),
      .rx_peer_sync_i(rx_peer_sync),
      .seg_evt_i     (seg_evt),
      .icred_evt_i   (icred_evt),
      .flush_done_i  (flush_done),
      .flush_count_i (flush_count),
      .lrx_evt_i     (lrx_evt),
      .rob_evt_i     (rob_evt),
      .egrant_evt_i  (egrant_evt),
      .link_tx_word_i(link_tx_valid_o & link_tx_ready_i),
      .link_rx_word_i(link_rx_valid_i & link_rx_ready_o),
      .host_beat_i   (s_axis_tvalid_i && s_axis_tready_o),
      .cell_wait_i   (cell_wait),
      .cell_offer_i  (tx_cell_valid || tx_c3_valid),
      .link_parked_i (link_parked),
      .link_usable_i (link_usable),
      .ltx_evt_i     (ltx_evt),
      .park_req_o    (park_req)
  );

  // A data cell in credit waits for link capacity, on either path
  assign cell_wait = (tx_cell_valid && !tx_cell_ready) || (tx_c3_valid && !tx_c3_ready);

endmodule
