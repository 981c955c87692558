module lfa_lrx
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    // fabric receive
    input  logic [NUM_LINKS-1:0]                   link_up_i,
    input  logic [NUM_LINKS-1:0]                   rx_valid_i,
    output logic [NUM_LINKS-1:0]                   rx_ready_o,
    input  logic [NUM_LINKS-1:0][LINK_W-1:0]       rx_data_i,
    // link state from ltx, link-local cells and receive credit to ltx
    input  logic [NUM_LINKS-1:0]                   link_clear_i,
    input  logic [NUM_LINKS-1:0]                   link_ready_i,
    output logic [NUM_LINKS-1:0]                   link_msg_valid_o,
    output link_msg_t [NUM_LINKS-1:0]              link_msg_o,
    output logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_o,
    // data cells to rob
    output logic [WR_STREAMS-1:0]                  rxs_valid_o,
    input  logic [WR_STREAMS-1:0]                  rxs_ready_i,
    output logic [WR_STREAMS-1:0]                  rxs_sop_o,
    output logic [WR_STREAMS-1:0]                  rxs_eop_o,
    output rx_cell_t [WR_STREAMS-1:0]              rxs_hdr_o,
    output logic [WR_STREAMS-1:0][HOST_W-1:0]      rxs_data_o,
    // end-to-end control cells
    output logic                                   grant_valid_o,
    input  logic                                   grant_ready_i,
    output grant_msg_t                             grant_o,
    output logic                                   vs_valid_o,
    input  logic                                   vs_ready_i,
    output vs_msg_t                                vs_o,
    output lrx_evt_t                               evt_o
);

endmodule
