// The ingress buffer holds cells in a column-striped memory of single-port
// macros: beat b of slot s sits in column (b + s) mod BEATS_PER_CELL of bank
// s / 256, so one-beat cells spread over every column. The seg write always
// goes ahead, and a read stream that meets it or the other stream in one macro
// waits a cycle. VOQ lists, the free slot supply and the admission accounting
// are in submodules, and the class occupancy is counted here. A flushed slot
// stays in its class until the walker puts it back on the free list.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_ibuf
  import lfa_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // free slots
    output logic                                         free_valid_o,
    output islot_t                                       free_slot_o,
    input  logic                                         free_take_i,
    input  class_t                                       free_class_i,
    // admission
    input  logic       [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] reserve_i,
    input  logic       [NUM_CLASSES-1:0][   SHIFT_W-1:0] class_shift_i,
    input  logic       [NUM_CLASSES-1:0][   SHIFT_W-1:0] voq_shift_i,
    output logic       [NUM_CLASSES-1:0]                 reserve_room_o,
    output logic                                         shared_room_o,
    output logic       [NUM_CLASSES-1:0]                 class_over_o,
    output logic       [NUM_CLASSES-1:0]                 class_full_o,
    output logic       [    NUM_VOQ-1:0]                 voq_over_o,
    // cell memory write
    input  logic                                         wr_valid_i,
    input  islot_t                                       wr_slot_i,
    input  logic       [ BEAT_IDX_W-1:0]                 wr_beat_i,
    input  logic       [     HOST_W-1:0]                 wr_data_i,
    // enqueue
    input  logic                                         enq_valid_i,
    input  voq_t                                         enq_voq_i,
    input  cell_desc_t                                   enq_desc_i,
    output logic       [    NUM_VOQ-1:0]                 nonempty_o,
    // dequeue, answered IBUF_DEQ_LAT cycles later
    input  logic                                         deq_valid_i,
    input  voq_t                                         deq_voq_i,
    output logic                                         deq_valid_o,
    output voq_t                                         deq_voq_o,
    output cell_desc_t                                   deq_desc_o,
    // dequeued slot released without transmission
    input  logic                                         rel_valid_i,
    input  islot_t                                       rel_slot_i,
    input  class_t                                       rel_class_i,
    // VOQ flush
    input  logic                                         flush_valid_i,
    input  voq_t                                         flush_voq_i,
    output logic                                         flush_ready_o,
    output logic                                         flush_done_o,
    output logic       [ IBUF_CNT_W-1:0]                 flush_count_o,
    // read streams
    input  logic       [ RD_STREAMS-1:0]                 rd_valid_i,
    output logic       [ RD_STREAMS-1:0]                 rd_ready_o,
    input  islot_t     [ RD_STREAMS-1:0]                 rd_slot_i,
    input  logic       [ RD_STREAMS-1:0][BEAT_IDX_W-1:0] rd_beat_i,
    input  logic       [ RD_STREAMS-1:0]                 rd_last_i,
    input  class_t     [ RD_STREAMS-1:0]                 rd_class_i,
    output logic       [ RD_STREAMS-1:0]                 rd_data_valid_o,
    output logic       [ RD_STREAMS-1:0][    HOST_W-1:0] rd_data_o
);

  localparam int unsigned BANK_SLOTS = 256;
  localparam int unsigned ROW_W = $clog2(BANK_SLOTS);
  localparam int unsigned NUM_BANKS = IBUF_SLOTS / BANK_SLOTS;
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned NUM_COLS = BEATS_PER_CELL;
  localparam int unsigned RETURNS = RD_STREAMS + 1;
  localparam int unsigned FREE_INPUTS = RETURNS + 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BEAT_IDX_W-1:0] col_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [IBUF_CNT_W-1:0] count_t;

  // Read arbitration
  bank_t                                              wr_bank;
  col_t                                               wr_col;
  col_t   [ RD_STREAMS-1:0]                           rd_col;
  bank_t  [ RD_STREAMS-1:0]                           rd_bank;
  logic   [ RD_STREAMS-1:0]                           rd_hits_write;
  logic                                               rd_clash;
  logic                                               rd_prio_q;
  logic   [ RD_STREAMS-1:0]                           rd_grant;
  logic   [ RD_STREAMS-1:0]                           rd_valid_q;
  col_t   [ RD_STREAMS-1:0]                           rd_col_q;
  bank_t  [ RD_STREAMS-1:0]                           rd_bank_q;
  logic   [ RD_STREAMS-1:0]                           rd_data_valid_q;
  logic   [ RD_STREAMS-1:0][  HOST_W-1:0]             rd_data_q;
  logic   [  NUM_BANKS-1:0][NUM_COLS-1:0][HOST_W-1:0] mem_rdata;

  // Returns and occupancy
  logic   [    RETURNS-1:0]                           ret_valid;
  islot_t [    RETURNS-1:0]                           ret_slot;
  class_t [    RETURNS-1:0]                           ret_class;
  logic                                               flush_done;
  count_t                                             flush_count;
  count_t [NUM_CLASSES-1:0]                           occ_q;
  logic                                               occ_en;
  count_t                                             free_slots;
  logic                                               walk_valid;
  islot_t                                             walk_slot;
  class_t                                             walk_class;
  count_t [NUM_CLASSES-1:0]                           voq_limit;
  logic   [FREE_INPUTS-1:0]                           free_in_valid;
  islot_t [FREE_INPUTS-1:0]                           free_in_slot;

  function automatic bank_t bank_of(islot_t slot);
    return bank_t'({{ROW_W{1'b0}}, slot} >> ROW_W);
  endfunction

  function automatic col_t col_of(col_t slot_low, col_t beat);
    return beat + slot_low;
  endfunction

  // Read arbitration: the write wins, a clash between streams alternates
  assign wr_bank = bank_of(wr_slot_i);
  assign wr_col  = col_of(col_t'(wr_slot_i), wr_beat_i);

  always_comb begin
    for (int stream = 0; stream < RD_STREAMS; stream++) begin
      rd_bank[stream] = bank_of(rd_slot_i[stream]);
      rd_col[stream] = col_of(col_t'(rd_slot_i[stream]), rd_beat_i[stream]);
      rd_hits_write[stream] = wr_valid_i && (wr_col == rd_col[stream]) &&
          (wr_bank == rd_bank[stream]);
    end
    rd_clash = &rd_valid_i && (rd_col[0] == rd_col[1]) && (rd_bank[0] == rd_bank[1]);
    rd_grant[0] = rd_valid_i[0] && !rd_hits_write[0] && !(rd_clash && rd_prio_q);
    rd_grant[1] = rd_valid_i[1] && !rd_hits_write[1] && !(rd_clash && !rd_prio_q);
  end

  assign rd_ready_o = rd_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_prio_q <= 1'b0;
    end else if (rd_clash && !rd_hits_write[0]) begin
      rd_prio_q <= !rd_prio_q;
    end
  end

  // Cell memory
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
      logic write_here;
      logic read0_here;
      logic read1_here;
      row_t addr;

      assign write_here = wr_valid_i && (wr_bank == bank_t'(bank)) && (wr_col == col_t'(col));
      assign read0_here = rd_grant[0] && (rd_bank[0] == bank_t'(bank)) &&
          (rd_col[0] == col_t'(col));
      assign read1_here = rd_grant[1] && (rd_bank[1] == bank_t'(bank)) &&
          (rd_col[1] == col_t'(col));
      assign addr = write_here ? row_t'(wr_slot_i) :
          read0_here ? row_t'(rd_slot_i[0]) : row_t'(rd_slot_i[1]);

      lfa_ram_sp #(
          .DEPTH(BANK_SLOTS),
          .WIDTH(HOST_W)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (write_here || read0_here || read1_here),
          .we_i   (write_here),
          .addr_i (addr),
          .wdata_i(wr_data_i),
          .rdata_o(mem_rdata[bank][col])
      );

      `LFA_ASSERT(one_access, $onehot0({write_here, read0_here, read1_here}), clk_i, rst_ni)
    end
  end

  // Read data two cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_col_q <= '0;
      rd_bank_q <= '0;
      rd_data_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_grant;
      rd_data_valid_q <= rd_valid_q;
      for (int stream = 0; stream < RD_STREAMS; stream++) begin
        if (rd_grant[stream]) begin
          rd_col_q[stream]  <= rd_col[stream];
          rd_bank_q[stream] <= rd_bank[stream];
        end
      end
    end
  end

  // Read data registers, one clock per stream
  for (genvar stream = 0; stream < RD_STREAMS; stream++) begin : g_rd_data
    logic [HOST_W-1:0] data_d;
    logic [HOST_W-1:0] data_q;
    logic data_en;
    logic data_clk;

    assign data_d  = rd_valid_q[stream] ? mem_rdata[rd_bank_q[stream]][rd_col_q[stream]] : data_q;
    assign data_en = rd_valid_q[stream] || !rst_ni;

    lfa_clk_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (data_en),
        .test_en_i(1'b0),
        .gclk_o   (data_clk)
    );

    always_ff @(posedge data_clk) begin
      data_q <= data_d;
    end

    assign rd_data_q[stream] = data_q;

    `LFA_ASSERT(a_data_gate, !data_en |-> data_d == data_q, clk_i, rst_ni)
  end

  assign rd_data_valid_o = rd_data_valid_q;
  assign rd_data_o = rd_data_q;

  // Slots coming back: last beats of both streams and the release port
  always_comb begin
    for (int stream = 0; stream < RD_STREAMS; stream++) begin
      ret_valid[stream] = rd_grant[stream] && rd_last_i[stream];
      ret_slot[stream]  = rd_slot_i[stream];
      ret_class[stream] = rd_class_i[stream];
    end
    ret_valid[RD_STREAMS] = rel_valid_i;
    ret_slot[RD_STREAMS]  = rel_slot_i;
    ret_class[RD_STREAMS] = rel_class_i;
  end

  // Class occupancy
  logic occ_clk;

  assign occ_en = free_take_i || (|ret_valid) || walk_valid;

  lfa_clk_gate u_occ_gate (
      .clk_i    (clk_i),
      .en_i     (occ_en || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (occ_clk)
  );

  always_ff @(posedge occ_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t occ;
        occ = occ_q[cls];
        if (free_take_i && (free_class_i == class_t'(cls))) begin
          occ = occ + 1'b1;
        end
        for (int ret = 0; ret < RETURNS; ret++) begin
          if (ret_valid[ret] && (ret_class[ret] == class_t'(cls))) begin
            occ = occ - 1'b1;
          end
        end
        if (walk_valid && (walk_class == class_t'(cls))) begin
          occ = occ - 1'b1;
        end
        occ_q[cls] <= occ;
      end
    end
  end

  // Admission accounting
  lfa_ibuf_admit u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reserve_i     (reserve_i),
      .class_shift_i (class_shift_i),
      .voq_shift_i   (voq_shift_i),
      .occ_i         (occ_q),
      .occ_moved_i   (occ_en),
      .take_i        (free_take_i),
      .take_class_i  (free_class_i),
      .reserve_room_o(reserve_room_o),
      .shared_room_o (shared_room_o),
      .class_over_o  (class_over_o),
      .class_full_o  (class_full_o),
      .voq_limit_o   (voq_limit)
  );

  lfa_ibuf_voq u_voq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enq_valid_i  (enq_valid_i),
      .enq_voq_i    (enq_voq_i),
      .enq_desc_i   (enq_desc_i),
      .nonempty_o   (nonempty_o),
      .voq_limit_i  (voq_limit),
      .over_o       (voq_over_o),
      .deq_valid_i  (deq_valid_i),
      .deq_voq_i    (deq_voq_i),
      .deq_valid_o  (deq_valid_o),
      .deq_voq_o    (deq_voq_o),
      .deq_desc_o   (deq_desc_o),
      .flush_valid_i(flush_valid_i),
      .flush_voq_i  (flush_voq_i),
      .flush_ready_o(flush_ready_o),
      .flush_done_o (flush_done),
      .flush_count_o(flush_count),
      .walk_valid_o (walk_valid),
      .walk_slot_o  (walk_slot),
      .walk_class_o (walk_class),
      .walk_take_i  (walk_valid)
  );

  assign flush_done_o  = flush_done;
  assign flush_count_o = flush_count;

  // Flushed slots join the returns and leave their class as they go
  assign free_in_valid = {walk_valid, ret_valid};
  assign free_in_slot  = {walk_slot, ret_slot};

  lfa_ibuf_free #(
      .RETURNS(FREE_INPUTS)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .free_valid_o(free_valid_o),
      .free_slot_o (free_slot_o),
      .free_take_i (free_take_i),
      .ret_valid_i (free_in_valid),
      .ret_slot_i  (free_in_slot),
      .free_slots_o(free_slots)
  );

  // Assertions
  for (genvar stream = 0; stream < RD_STREAMS; stream++) begin : g_rd_check
    `LFA_ASSERT_HANDSHAKE(
        rd, rd_valid_i[stream], rd_ready_o[stream], {
        rd_slot_i[stream], rd_beat_i[stream], rd_last_i[stream], rd_class_i[stream]}, clk_i, rst_ni)
    `LFA_ASSERT(rd_data_known, rd_data_valid_o[stream] |-> !$isunknown(rd_data_o[stream]), clk_i,
                rst_ni)
  end

  // Every slot is free or counted in some class
  `LFA_ASSERT(slots_conserved,
              free_slots + occ_q[0] + occ_q[1] + occ_q[2] + occ_q[3] == count_t'(IBUF_SLOTS),
              clk_i, rst_ni)
  `LFA_ASSERT(read_return_distinct, &ret_valid[RD_STREAMS-1:0] |-> ret_slot[0] != ret_slot[1],
              clk_i, rst_ni)
  `LFA_ASSERT(
      release_distinct,
      rel_valid_i && |ret_valid[RD_STREAMS-1:0] |-> (!ret_valid[0] || rel_slot_i != ret_slot[0]) && (!ret_valid[1] || rel_slot_i != ret_slot[1]),
      clk_i, rst_ni)
  `LFA_ASSERT(enq_not_offered, enq_valid_i && free_valid_o |-> enq_desc_i.slot != free_slot_o,
              clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(rd_ready_known, rd_ready_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(occ_known, occ_q, clk_i, rst_ni)
  `LFA_COVER(read_waits_write, rd_valid_i[0] && rd_hits_write[0], clk_i, rst_ni)
  `LFA_COVER(read_clash, rd_clash, clk_i, rst_ni)

endmodule
