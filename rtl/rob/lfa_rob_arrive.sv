// Write streams from lrx. Each stream feeds a queue of three beats, and a first
// beat enters only when its header is picked for the check (one header per cycle,
// class 3 first). The check result joins a result queue of the stream a cycle
// later, and the head beat is then written or, for a dropped cell, discarded, so
// the next cell is checked while the cell before it is still being written.

`include "lfa_assert.svh"

module lfa_rob_arrive
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      [WR_STREAMS-1:0]                 rxs_valid_i,
    output logic      [WR_STREAMS-1:0]                 rxs_ready_o,
    input  logic      [WR_STREAMS-1:0]                 rxs_sop_i,
    input  logic      [WR_STREAMS-1:0]                 rxs_eop_i,
    input  rx_cell_t  [WR_STREAMS-1:0]                 rxs_hdr_i,
    input  logic      [WR_STREAMS-1:0][    HOST_W-1:0] rxs_data_i,
    // header lookup this cycle, check next cycle
    output logic                                       pick_valid_o,
    output ctx_t                                       pick_ctx_o,
    output chunk_no_t                                  pick_chunk_o,
    output logic                                       check_valid_o,
    output rx_cell_t                                   check_hdr_o,
    input  logic                                       accept_i,
    input  rslot_t                                     accept_slot_i,
    // beat writes
    output logic      [WR_STREAMS-1:0]                 wr_req_o,
    output logic      [WR_STREAMS-1:0]                 wr_top_o,
    output rslot_t    [WR_STREAMS-1:0]                 wr_slot_o,
    output logic      [WR_STREAMS-1:0][BEAT_IDX_W-1:0] wr_beat_o,
    output logic      [WR_STREAMS-1:0][    HOST_W-1:0] wr_data_o,
    input  logic      [WR_STREAMS-1:0]                 wr_grant_i,
    // cells being written and cells completed
    output logic      [WR_STREAMS-1:0]                 writing_o,
    output logic      [WR_STREAMS-1:0]                 done_o,
    output ctx_t      [WR_STREAMS-1:0]                 ctx_o,
    // accepted cells of a source still held, for the restart flush
    input  node_t                                      flush_src_i,
    output logic                                       src_busy_o
);

  localparam int unsigned DEPTH = 3;
  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);

  typedef logic [1:0] index_t;

  if (WR_STREAMS != 2) begin : g_bad_streams
    $error("lfa_rob_arrive: the header pick takes turns between exactly two streams");
  end

  function automatic index_t next_index(index_t index);
    return (index == index_t'(DEPTH - 1)) ? '0 : index + index_t'(1);
  endfunction

  arrive_beat_t [WR_STREAMS-1:0][DEPTH-1:0] beat_q;
  index_t [WR_STREAMS-1:0] beat_rd_q;
  index_t [WR_STREAMS-1:0] beat_wr_q;
  index_t [WR_STREAMS-1:0] beat_count_q;
  arrive_cell_t [WR_STREAMS-1:0][DEPTH-1:0] cell_q;
  logic [WR_STREAMS-1:0][DEPTH-1:0] cell_valid_q;
  index_t [WR_STREAMS-1:0] cell_rd_q;
  index_t [WR_STREAMS-1:0] cell_wr_q;
  logic [WR_STREAMS-1:0][BEAT_IDX_W-1:0] index_q;

  logic [WR_STREAMS-1:0] room;
  logic [WR_STREAMS-1:0] waiting;
  logic [WR_STREAMS-1:0] top;
  logic [WR_STREAMS-1:0] picked;
  logic [WR_STREAMS-1:0] take;
  logic [WR_STREAMS-1:0] go;
  logic [WR_STREAMS-1:0] pop;
  logic [WR_STREAMS-1:0] cell_push;
  arrive_beat_t [WR_STREAMS-1:0] head;
  arrive_cell_t [WR_STREAMS-1:0] head_cell;
  arrive_cell_t result;

  logic pick_stream;
  rx_cell_t pick_hdr;
  logic favour_q;
  logic check_valid_q;
  logic check_stream_q;
  rx_cell_t check_hdr_q;

  // Header pick
  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      room[w] = beat_count_q[w] != index_t'(DEPTH);
      waiting[w] = rxs_valid_i[w] && rxs_sop_i[w] && room[w];
      top[w] = waiting[w] && (rxs_hdr_i[w].cls == 2'd3);
    end
    pick_valid_o = |waiting;
    if (top != '0) begin
      pick_stream = top[favour_q] ? favour_q : !favour_q;
    end else begin
      pick_stream = waiting[favour_q] ? favour_q : !favour_q;
    end
    pick_hdr = rxs_hdr_i[pick_stream];
    pick_ctx_o = voq_of(pick_hdr.src, pick_hdr.cls);
    pick_chunk_o = pick_hdr.seq[SEQ_W-1:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      favour_q <= 1'b0;
    end else begin
      check_valid_q <= pick_valid_o;
      if (pick_valid_o) begin
        favour_q <= !pick_stream;
      end
    end
  end

  logic check_clk;

  lfa_clk_gate u_check_gate (
      .clk_i    (clk_i),
      .en_i     (pick_valid_o),
      .test_en_i(1'b0),
      .gclk_o   (check_clk)
  );

  always_ff @(posedge check_clk) begin
    if (pick_valid_o) begin
      check_stream_q <= pick_stream;
      check_hdr_q <= pick_hdr;
    end
  end

  assign check_valid_o = check_valid_q;
  assign check_hdr_o   = check_hdr_q;

  // Intake
  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      picked[w] = pick_valid_o && (pick_stream == 1'(w));
      rxs_ready_o[w] = room[w] && (!rxs_sop_i[w] || picked[w]);
      take[w] = rxs_valid_i[w] && rxs_ready_o[w];
    end
  end

  // Check results
  always_comb begin
    result.accept = accept_i;
    result.slot = accept_slot_i;
    result.final_beat = BEAT_IDX_W'(check_hdr_q.len_m1 >> BYTE_IDX_W);
    result.ctx = voq_of(check_hdr_q.src, check_hdr_q.cls);
    for (int w = 0; w < WR_STREAMS; w++) begin
      cell_push[w] = check_valid_q && (check_stream_q == 1'(w));
    end
  end

  // Writes
  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      head[w] = beat_q[w][beat_rd_q[w]];
      head_cell[w] = cell_q[w][cell_rd_q[w]];
      go[w] = (beat_count_q[w] != '0) && cell_valid_q[w][cell_rd_q[w]];
      wr_req_o[w] = go[w] && head_cell[w].accept;
      wr_top_o[w] = voq_class(head_cell[w].ctx) == 2'd3;
      wr_slot_o[w] = head_cell[w].slot;
      wr_beat_o[w] = index_q[w];
      wr_data_o[w] = head[w].data;
      pop[w] = go[w] && (!head_cell[w].accept || wr_grant_i[w]);
      done_o[w] = pop[w] && head_cell[w].accept && head[w].eop;
      writing_o[w] = cell_valid_q[w][cell_rd_q[w]] && head_cell[w].accept;
      ctx_o[w] = head_cell[w].ctx;
    end
  end

  always_comb begin
    src_busy_o = 1'b0;
    for (int w = 0; w < WR_STREAMS; w++) begin
      for (int i = 0; i < DEPTH; i++) begin
        logic held;
        held = cell_valid_q[w][i] && cell_q[w][i].accept;
        if (held && voq_node(cell_q[w][i].ctx) == flush_src_i) begin
          src_busy_o = 1'b1;
        end
      end
    end
  end

  // Queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_rd_q <= '0;
      beat_wr_q <= '0;
      beat_count_q <= '0;
      cell_valid_q <= '0;
      cell_rd_q <= '0;
      cell_wr_q <= '0;
      index_q <= '0;
    end else begin
      for (int w = 0; w < WR_STREAMS; w++) begin
        if (take[w]) begin
          beat_wr_q[w] <= next_index(beat_wr_q[w]);
        end
        if (pop[w]) begin
          beat_rd_q[w] <= next_index(beat_rd_q[w]);
          index_q[w]   <= head[w].eop ? '0 : index_q[w] + BEAT_IDX_W'(1);
        end
        if (take[w] != pop[w]) begin
          beat_count_q[w] <= take[w] ? beat_count_q[w] + index_t'(1) :
              beat_count_q[w] - index_t'(1);
        end
        if (cell_push[w]) begin
          cell_valid_q[w][cell_wr_q[w]] <= 1'b1;
          cell_wr_q[w] <= next_index(cell_wr_q[w]);
        end
        if (pop[w] && head[w].eop) begin
          cell_valid_q[w][cell_rd_q[w]] <= 1'b0;
          cell_rd_q[w] <= next_index(cell_rd_q[w]);
        end
      end
    end
  end

  // Queue entries, clocked only when written
  logic beat_clk;
  logic cell_clk;

  lfa_clk_gate u_beat_gate (
      .clk_i    (clk_i),
      .en_i     (|take),
      .test_en_i(1'b0),
      .gclk_o   (beat_clk)
  );

  lfa_clk_gate u_cell_gate (
      .clk_i    (clk_i),
      .en_i     (check_valid_q),
      .test_en_i(1'b0),
      .gclk_o   (cell_clk)
  );

  always_ff @(posedge beat_clk) begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (take[w]) begin
        beat_q[w][beat_wr_q[w]] <= '{sop: rxs_sop_i[w], eop: rxs_eop_i[w], data: rxs_data_i[w]};
      end
    end
  end

  always_ff @(posedge cell_clk) begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (cell_push[w]) begin
        cell_q[w][cell_wr_q[w]] <= result;
      end
    end
  end

  // Stream framing as lrx sends it
  logic [WR_STREAMS-1:0] in_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_cell_q <= '0;
    end else begin
      for (int w = 0; w < WR_STREAMS; w++) begin
        if (take[w]) begin
          in_cell_q[w] <= !rxs_eop_i[w];
        end
      end
    end
  end

  for (genvar w = 0; w < WR_STREAMS; w++) begin : g_stream_assert
    `LFA_ASSERT_HANDSHAKE(a_rxs, rxs_valid_i[w], rxs_ready_o[w], {rxs_sop_i[w], rxs_eop_i[w]},
                          clk_i, rst_ni)
    `LFA_ASSERT(a_rxs_sop_first, !rxs_valid_i[w] || (rxs_sop_i[w] == !in_cell_q[w]), clk_i, rst_ni)
    `LFA_ASSERT(a_rxs_eop_count,
                !(pop[w] && head_cell[w].accept) || (head[w].eop == (index_q[w] ==
                head_cell[w].final_beat)),
                clk_i, rst_ni)
    `LFA_ASSERT(a_head_first, !go[w] || (head[w].sop == (index_q[w] == '0)), clk_i, rst_ni)
    `LFA_ASSERT(a_open_cell_checked, !(beat_count_q[w] != '0 && !head[w].sop) || go[w], clk_i,
                rst_ni)
    `LFA_ASSERT(a_result_room, !cell_push[w] || !cell_valid_q[w][cell_wr_q[w]], clk_i, rst_ni)
    `LFA_ASSERT(a_result_in_order,
                !(cell_push[w] && cell_valid_q[w][cell_rd_q[w]]) || cell_wr_q[w] != cell_rd_q[w],
                clk_i, rst_ni)
    `LFA_COVER(c_next_behind_last, pop[w] && head[w].eop && take[w] && rxs_sop_i[w], clk_i, rst_ni)
    `LFA_COVER(c_queue_full, beat_count_q[w] == index_t'(DEPTH), clk_i, rst_ni)
  end

  `LFA_ASSERT(a_pick_taken, !pick_valid_o || take[pick_stream], clk_i, rst_ni)
  `LFA_COVER(c_top_header_first, pick_valid_o && (top != '0) && (waiting != top), clk_i, rst_ni)

endmodule
