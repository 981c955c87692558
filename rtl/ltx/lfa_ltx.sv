module lfa_ltx
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    // fabric transmit
    input  logic [NUM_LINKS-1:0]                   link_up_i,
    output logic [NUM_LINKS-1:0]                   tx_valid_o,
    input  logic [NUM_LINKS-1:0]                   tx_ready_i,
    output logic [NUM_LINKS-1:0][LINK_W-1:0]       tx_data_o,
    // data cells and VOQ_STATE from icred
    output logic [NUM_CLASSES-1:0]                 class_ok_o,
    input  logic                                   cell_valid_i,
    output logic                                   cell_ready_o,
    input  tx_cell_t                               cell_i,
    input  logic                                   vs_valid_i,
    output logic                                   vs_ready_o,
    input  vs_msg_t                                vs_i,
    // GRANT from egrant
    input  logic                                   grant_valid_i,
    output logic                                   grant_ready_o,
    input  grant_msg_t                             grant_i,
    // ibuf read streams
    output logic [RD_STREAMS-1:0]                  rd_valid_o,
    input  logic [RD_STREAMS-1:0]                  rd_ready_i,
    output islot_t [RD_STREAMS-1:0]                rd_slot_o,
    output logic [RD_STREAMS-1:0][BEAT_IDX_W-1:0]  rd_beat_o,
    output logic [RD_STREAMS-1:0]                  rd_last_o,
    output class_t [RD_STREAMS-1:0]                rd_class_o,
    input  logic [RD_STREAMS-1:0]                  rd_data_valid_i,
    input  logic [RD_STREAMS-1:0][HOST_W-1:0]      rd_data_i,
    // link-local cells and receive credit from lrx
    input  logic [NUM_LINKS-1:0]                   link_msg_valid_i,
    input  link_msg_t [NUM_LINKS-1:0]              link_msg_i,
    input  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_i,
    output logic [NUM_LINKS-1:0]                   link_clear_o,
    output logic [NUM_LINKS-1:0]                   link_ready_o
);

endmodule
