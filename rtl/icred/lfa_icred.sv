module lfa_icred
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    // ibuf
    input  logic [NUM_VOQ-1:0]                     nonempty_i,
    input  logic                                   enq_valid_i,
    input  voq_t                                   enq_voq_i,
    output logic                                   deq_valid_o,
    output voq_t                                   deq_voq_o,
    input  logic                                   deq_valid_i,
    input  voq_t                                   deq_voq_i,
    input  cell_desc_t                             deq_desc_i,
    output logic                                   rel_valid_o,
    output islot_t                                 rel_slot_o,
    output class_t                                 rel_class_o,
    output logic                                   flush_valid_o,
    output voq_t                                   flush_voq_o,
    input  logic                                   flush_ready_i,
    // ltx
    input  logic [NUM_CLASSES-1:0]                 class_ok_i,
    output logic                                   cell_valid_o,
    input  logic                                   cell_ready_i,
    output tx_cell_t                               cell_o,
    output logic                                   vs_valid_o,
    input  logic                                   vs_ready_i,
    output vs_msg_t                                vs_o,
    // GRANT from lrx
    input  logic                                   grant_valid_i,
    output logic                                   grant_ready_o,
    input  grant_msg_t                             grant_i,
    output logic [NUM_NODES-1:0]                   peer_sync_o,
    output icred_evt_t                             evt_o
);

endmodule
