module lfa_ibuf
  import lfa_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // free slots
    output logic                                   free_valid_o,
    output islot_t                                 free_slot_o,
    input  logic                                   free_take_i,
    input  class_t                                 free_class_i,
    output logic [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] class_occ_o,
    // cell memory write
    input  logic                                   wr_valid_i,
    input  islot_t                                 wr_slot_i,
    input  logic [BEAT_IDX_W-1:0]                  wr_beat_i,
    input  logic [HOST_W-1:0]                      wr_data_i,
    // enqueue
    input  logic                                   enq_valid_i,
    input  voq_t                                   enq_voq_i,
    input  cell_desc_t                             enq_desc_i,
    output logic [NUM_VOQ-1:0]                     nonempty_o,
    // dequeue, answered IBUF_DEQ_LAT cycles later
    input  logic                                   deq_valid_i,
    input  voq_t                                   deq_voq_i,
    output logic                                   deq_valid_o,
    output voq_t                                   deq_voq_o,
    output cell_desc_t                             deq_desc_o,
    // dequeued slot released without transmission
    input  logic                                   rel_valid_i,
    input  islot_t                                 rel_slot_i,
    input  class_t                                 rel_class_i,
    // VOQ flush
    input  logic                                   flush_valid_i,
    input  voq_t                                   flush_voq_i,
    output logic                                   flush_ready_o,
    // read streams
    input  logic [RD_STREAMS-1:0]                  rd_valid_i,
    output logic [RD_STREAMS-1:0]                  rd_ready_o,
    input  islot_t [RD_STREAMS-1:0]                rd_slot_i,
    input  logic [RD_STREAMS-1:0][BEAT_IDX_W-1:0]  rd_beat_i,
    input  logic [RD_STREAMS-1:0]                  rd_last_i,
    input  class_t [RD_STREAMS-1:0]                rd_class_i,
    output logic [RD_STREAMS-1:0]                  rd_data_valid_o,
    output logic [RD_STREAMS-1:0][HOST_W-1:0]      rd_data_o
);

endmodule
