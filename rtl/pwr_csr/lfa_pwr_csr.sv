module lfa_pwr_csr
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // APB4 slave
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic [APB_ADDR_W-1:0]                  paddr_i,
    input  logic [31:0]                            pwdata_i,
    input  logic [3:0]                             pstrb_i,
    input  logic [2:0]                             pprot_i,
    output logic [31:0]                            prdata_o,
    output logic                                   pready_o,
    output logic                                   pslverr_o,
    output logic                                   irq_o,
    output cfg_t                                   cfg_o,
    // status and events
    input  logic [NUM_LINKS-1:0]                   link_up_i,
    input  logic [NUM_LINKS-1:0]                   link_ready_i,
    input  logic [NUM_NODES-1:0]                   tx_peer_sync_i,
    input  logic [NUM_NODES-1:0]                   rx_peer_sync_i,
    input  seg_evt_t                               seg_evt_i,
    input  icred_evt_t                             icred_evt_i,
    input  lrx_evt_t                               lrx_evt_i,
    input  rob_evt_t                               rob_evt_i,
    input  egrant_evt_t                            egrant_evt_i
);

endmodule
