// Egress queues, beat reader and AXI4-Stream master of the reorder buffer.
// Committed cells wait in a class 3 queue or a queue shared by classes 0 to 2;
// at each cell boundary the reader takes class 3 first and reads one beat per
// cycle while the output FIFO has room. A chunk whose last cell it has read is
// handed back for freeing only then, so a freed chunk is never still being read.

`include "lfa_assert.svh"

module lfa_rob_out
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                            clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  node_t                           node_id_i,
    // queue
    input  logic                            push_valid_i,
    input  out_entry_t                      push_i,
    output logic       [               2:0] low_room_o,
    output logic       [               1:0] top_room_o,
    output logic                            idle_o,
    // cell memory read
    output logic                            rd_valid_o,
    output rslot_t                          rd_slot_o,
    output logic       [    BEAT_IDX_W-1:0] rd_beat_o,
    input  logic       [        HOST_W-1:0] rd_data_i,
    // chunk read out
    output logic                            free_valid_o,
    output ctx_t                            free_ctx_o,
    output pchunk_t                         free_pchunk_o,
    // host egress
    output logic                            m_axis_tvalid_o,
    input  logic                            m_axis_tready_i,
    output logic       [        HOST_W-1:0] m_axis_tdata_o,
    output logic       [        KEEP_W-1:0] m_axis_tkeep_o,
    output logic                            m_axis_tlast_o,
    output logic       [CLASS_W+NODE_W-1:0] m_axis_tid_o,
    output node_t                           m_axis_tdest_o,
    output logic       [         CLASS_W:0] m_axis_tuser_o
);

  localparam int unsigned LOW_DEPTH = 4;
  localparam int unsigned TOP_DEPTH = 2;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);

  out_entry_t [LOW_DEPTH-1:0] low_queue_q;
  logic [1:0] low_rd_q;
  logic [1:0] low_wr_q;
  logic [2:0] low_count_q;
  out_entry_t [TOP_DEPTH-1:0] top_queue_q;
  logic top_rd_q;
  logic top_wr_q;
  logic [1:0] top_count_q;
  logic push_top;
  logic push_low;
  logic use_top;
  logic reading_top_q;
  logic head_valid;
  logic queue_pop;
  out_entry_t head;

  logic [BEAT_IDX_W-1:0] beat_q;
  logic [BEAT_IDX_W-1:0] final_beat;
  logic final_step;
  logic step;
  logic fifo_space;

  logic pipe_valid_q;
  beat_meta_t pipe_meta_q;
  beat_meta_t step_meta;

  out_beat_t [FIFO_DEPTH-1:0] fifo_q;
  logic [1:0] fifo_rd_q;
  logic [1:0] fifo_wr_q;
  logic [2:0] fifo_count_q;
  logic fifo_push;
  logic fifo_pop;
  out_beat_t fifo_in;

  // Queues
  assign push_top = push_valid_i && (push_i.cls == 2'd3);
  assign push_low = push_valid_i && (push_i.cls != 2'd3);
  assign low_room_o = 3'(LOW_DEPTH) - low_count_q;
  assign top_room_o = 2'(TOP_DEPTH) - top_count_q;
  assign idle_o = (low_count_q == '0) && (top_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_rd_q <= '0;
      low_wr_q <= '0;
      low_count_q <= '0;
      top_rd_q <= 1'b0;
      top_wr_q <= 1'b0;
      top_count_q <= '0;
    end else begin
      if (push_low) begin
        low_wr_q <= low_wr_q + 2'd1;
      end
      if (queue_pop && !use_top) begin
        low_rd_q <= low_rd_q + 2'd1;
      end
      low_count_q <= low_count_q + 3'(push_low) - 3'(queue_pop && !use_top);
      if (push_top) begin
        top_wr_q <= !top_wr_q;
      end
      if (queue_pop && use_top) begin
        top_rd_q <= !top_rd_q;
      end
      top_count_q <= top_count_q + 2'(push_top) - 2'(queue_pop && use_top);
    end
  end

  // Queue, meta and FIFO entries are clocked only when written
  logic queue_clk;
  logic meta_clk;
  logic fifo_clk;

  lfa_clk_gate u_queue_gate (
      .clk_i    (clk_i),
      .en_i     (push_valid_i),
      .test_en_i(1'b0),
      .gclk_o   (queue_clk)
  );

  always_ff @(posedge queue_clk) begin
    if (push_low) begin
      low_queue_q[low_wr_q] <= push_i;
    end
    if (push_top) begin
      top_queue_q[top_wr_q] <= push_i;
    end
  end

  // Queue choice, made only at a cell boundary
  assign use_top = (beat_q == '0) ? (top_count_q != '0) : reading_top_q;
  assign head_valid = use_top || (low_count_q != '0);
  assign head = use_top ? top_queue_q[top_rd_q] : low_queue_q[low_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_top_q <= 1'b0;
    end else if (step) begin
      reading_top_q <= use_top;
    end
  end

  // Beat reader
  assign final_beat = BEAT_IDX_W'(head.len_m1 >> BYTE_IDX_W);
  assign fifo_space = (32'(fifo_count_q) + 32'(pipe_valid_q)) < FIFO_DEPTH;
  assign step = head_valid && (fifo_space || head.op == OUT_NONE);
  assign final_step = (head.op != OUT_DATA) || (beat_q == final_beat);
  assign queue_pop = step && final_step;

  assign rd_valid_o = step && (head.op == OUT_DATA);
  assign rd_slot_o = head.slot;
  assign rd_beat_o = beat_q;

  assign free_valid_o = queue_pop && head.free;
  assign free_ctx_o = head.free_ctx;
  assign free_pchunk_o = head.free_pchunk;

  always_comb begin
    logic [LEN_W:0] bytes_left;
    bytes_left = (LEN_W + 1)'(head.len_m1) + (LEN_W + 1)'(1)
        - (LEN_W + 1)'({beat_q, BYTE_IDX_W'(0)});
    step_meta.keep = '0;
    for (int b = 0; b < KEEP_W; b++) begin
      step_meta.keep[b] = (head.op == OUT_DATA) && ((LEN_W + 1)'(b) < bytes_left);
    end
    step_meta.last = final_step && head.last;
    step_meta.cut = final_step && head.cut;
    step_meta.null_beat = (head.op == OUT_NULL);
    step_meta.cls = head.cls;
    step_meta.src = head.src;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      pipe_valid_q <= 1'b0;
    end else begin
      if (queue_pop) begin
        beat_q <= '0;
      end else if (step) begin
        beat_q <= beat_q + BEAT_IDX_W'(1);
      end
      pipe_valid_q <= step && (head.op != OUT_NONE);
    end
  end

  lfa_clk_gate u_meta_gate (
      .clk_i    (clk_i),
      .en_i     (step),
      .test_en_i(1'b0),
      .gclk_o   (meta_clk)
  );

  always_ff @(posedge meta_clk) begin
    if (step) begin
      pipe_meta_q <= step_meta;
    end
  end

  // Output FIFO
  assign fifo_push = pipe_valid_q;
  assign fifo_pop = m_axis_tvalid_o && m_axis_tready_i;
  assign fifo_in.data = pipe_meta_q.null_beat ? '0 : rd_data_i;
  assign fifo_in.meta = pipe_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q <= '0;
      fifo_wr_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= fifo_wr_q + 2'd1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 2'd1;
      end
      fifo_count_q <= fifo_count_q + 3'(fifo_push) - 3'(fifo_pop);
    end
  end

  lfa_clk_gate u_fifo_gate (
      .clk_i    (clk_i),
      .en_i     (fifo_push),
      .test_en_i(1'b0),
      .gclk_o   (fifo_clk)
  );

  always_ff @(posedge fifo_clk) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q] <= fifo_in;
    end
  end

  // Host port
  always_comb begin
    out_beat_t beat;
    beat = fifo_q[fifo_rd_q];
    m_axis_tvalid_o = (fifo_count_q != '0);
    m_axis_tdata_o = beat.data;
    m_axis_tkeep_o = beat.meta.keep;
    m_axis_tlast_o = beat.meta.last;
    m_axis_tid_o = {beat.meta.cls, beat.meta.src};
    m_axis_tdest_o = node_id_i;
    m_axis_tuser_o = {beat.meta.cut, beat.meta.cls};
  end

  `LFA_ASSERT(a_low_overflow, !(push_low && low_count_q == 3'(LOW_DEPTH)), clk_i, rst_ni)
  `LFA_ASSERT(a_top_overflow, !(push_top && top_count_q == 2'(TOP_DEPTH)), clk_i, rst_ni)
  `LFA_ASSERT(a_head_class, !head_valid || ((head.cls == 2'd3) == use_top), clk_i, rst_ni)
  `LFA_COVER(c_top_overtakes, step && use_top && (beat_q == '0) && (low_count_q != '0), clk_i,
             rst_ni)
  `LFA_ASSERT(a_fifo_overflow, !(fifo_push && !fifo_pop && fifo_count_q == 3'(FIFO_DEPTH)), clk_i,
              rst_ni)
  `LFA_ASSERT_HANDSHAKE(a_axis, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tkeep_o,
                                                                   m_axis_tlast_o, m_axis_tid_o,
                                                                   m_axis_tuser_o}, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_axis_known, {m_axis_tvalid_o, free_valid_o, rd_valid_o}, clk_i, rst_ni)
  `LFA_ASSERT(a_axis_data_known, !m_axis_tvalid_o || !$isunknown
              ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}), clk_i, rst_ni)
  `LFA_ASSERT(
      a_null_ends,
      !(m_axis_tvalid_o && m_axis_tkeep_o == '0) || (m_axis_tlast_o && m_axis_tuser_o[CLASS_W]),
      clk_i, rst_ni)

endmodule
