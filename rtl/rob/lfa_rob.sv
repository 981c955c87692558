module lfa_rob
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    // data cells from lrx
    input  logic [WR_STREAMS-1:0]                  rxs_valid_i,
    output logic [WR_STREAMS-1:0]                  rxs_ready_o,
    input  logic [WR_STREAMS-1:0]                  rxs_sop_i,
    input  logic [WR_STREAMS-1:0]                  rxs_eop_i,
    input  rx_cell_t [WR_STREAMS-1:0]              rxs_hdr_i,
    input  logic [WR_STREAMS-1:0][HOST_W-1:0]      rxs_data_i,
    // egrant
    input  logic                                   alloc_valid_i,
    input  chunk_alloc_t                           alloc_i,
    output logic                                   free_valid_o,
    output chunk_free_t                            free_o,
    input  logic                                   edge_valid_i,
    input  rob_edge_t                              edge_i,
    input  logic                                   flush_valid_i,
    input  node_t                                  flush_src_i,
    output logic                                   flush_done_o,
    input  epoch_t [NUM_NODES-1:0]                 peer_epoch_i,
    input  logic [NUM_NODES-1:0]                   peer_sync_i,
    output logic [NUM_CLASSES-1:0]                 owner_valid_o,
    output node_t [NUM_CLASSES-1:0]                owner_node_o,
    // host egress
    output logic                                   m_axis_tvalid_o,
    input  logic                                   m_axis_tready_i,
    output logic [HOST_W-1:0]                      m_axis_tdata_o,
    output logic [KEEP_W-1:0]                      m_axis_tkeep_o,
    output logic                                   m_axis_tlast_o,
    output logic [CLASS_W+NODE_W-1:0]              m_axis_tid_o,
    output node_t                                  m_axis_tdest_o,
    output logic [CLASS_W:0]                       m_axis_tuser_o,
    output rob_evt_t                               evt_o
);

endmodule
