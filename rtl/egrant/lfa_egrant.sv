module lfa_egrant
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    // VOQ_STATE from lrx, GRANT to ltx
    input  logic                                   vs_valid_i,
    output logic                                   vs_ready_o,
    input  vs_msg_t                                vs_i,
    output logic                                   grant_valid_o,
    input  logic                                   grant_ready_i,
    output grant_msg_t                             grant_o,
    // rob
    output logic                                   alloc_valid_o,
    output chunk_alloc_t                           alloc_o,
    input  logic                                   free_valid_i,
    input  chunk_free_t                            free_i,
    output logic                                   edge_valid_o,
    output rob_edge_t                              edge_o,
    output logic                                   flush_valid_o,
    output node_t                                  flush_src_o,
    input  logic                                   flush_done_i,
    output epoch_t [NUM_NODES-1:0]                 peer_epoch_o,
    output logic [NUM_NODES-1:0]                   peer_sync_o,
    input  logic [NUM_CLASSES-1:0]                 owner_valid_i,
    input  node_t [NUM_CLASSES-1:0]                owner_node_i,
    output egrant_evt_t                            evt_o
);

endmodule
