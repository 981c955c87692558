module lfa_seg
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    // host ingress
    input  logic                                   s_axis_tvalid_i,
    output logic                                   s_axis_tready_o,
    input  logic [HOST_W-1:0]                      s_axis_tdata_i,
    input  logic [KEEP_W-1:0]                      s_axis_tkeep_i,
    input  logic                                   s_axis_tlast_i,
    input  class_t                                 s_axis_tid_i,
    input  node_t                                  s_axis_tdest_i,
    input  class_t                                 s_axis_tuser_i,
    // free slots
    input  logic                                   free_valid_i,
    input  islot_t                                 free_slot_i,
    output logic                                   free_take_o,
    output class_t                                 free_class_o,
    input  logic [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] class_occ_i,
    // cell memory write
    output logic                                   wr_valid_o,
    output islot_t                                 wr_slot_o,
    output logic [BEAT_IDX_W-1:0]                  wr_beat_o,
    output logic [HOST_W-1:0]                      wr_data_o,
    // enqueue
    output logic                                   enq_valid_o,
    output voq_t                                   enq_voq_o,
    output cell_desc_t                             enq_desc_o,
    output seg_evt_t                               evt_o
);

endmodule
