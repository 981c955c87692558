// One ibuf read stream: slot reads for committed data cells. Class 3 jobs and
// lower jobs queue apart, each in commit order, and a beat of the class 3 head
// goes ahead of the lower head at every beat, so a class 3 cell never waits
// for the rest of a lower cell's read.

`include "lfa_assert.svh"

module lfa_ltx_stream
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // jobs from the dispatcher
    input  logic                    push_i,
    input  job_t                    job_i,
    output logic   [    LOAD_W-1:0] load_o,
    output logic                    done_o,
    output logic   [LINK_IDX_W-1:0] done_link_o,
    // ibuf read port
    output logic                    rd_valid_o,
    input  logic                    rd_ready_i,
    output islot_t                  rd_slot_o,
    output logic   [BEAT_IDX_W-1:0] rd_beat_o,
    output logic                    rd_last_o,
    output class_t                  rd_class_o,
    input  logic                    rd_data_valid_i,
    input  logic   [    HOST_W-1:0] rd_data_i,
    // transmit buffer write
    output logic                    wr_valid_o,
    output logic   [LINK_IDX_W-1:0] wr_link_o,
    output logic   [     ROW_W-1:0] wr_row_o,
    output logic   [    HOST_W-1:0] wr_data_o
);

  job_t [KINDS-1:0][JOB_DEPTH-1:0] jobs_q;
  logic [KINDS-1:0][JOB_PTR_W-1:0] head_q;
  logic [KINDS-1:0][JOB_PTR_W-1:0] tail_q;
  logic [KINDS-1:0][JOB_CNT_W-1:0] count_q;
  logic [KINDS-1:0][BEAT_IDX_W-1:0] beat_q;
  logic [LOAD_W-1:0] load_q;
  job_t [KINDS-1:0] kind_head;
  logic [KINDS-1:0] kind_valid;
  logic [KINDS-1:0] push;
  logic [KINDS-1:0] grant;
  logic [KINDS-1:0] pop;
  logic upper_turn;
  logic hold_q;
  logic hold_upper_q;
  job_t head;
  logic [BEAT_IDX_W-1:0] beat;

  // Beats granted, waiting for their data
  logic [IBUF_DEQ_LAT-1:0] pend_valid_q;
  logic [IBUF_DEQ_LAT-1:0][LINK_IDX_W-1:0] pend_link_q;
  logic [IBUF_DEQ_LAT-1:0][ROW_W-1:0] pend_row_q;

  // An empty queue shows the job being pushed, so the first read goes out in
  // the cycle after the commit
  always_comb begin
    push[UPPER] = push_i && job_i.cls == class_t'(NUM_CLASSES - 1);
    push[LOWER] = push_i && job_i.cls != class_t'(NUM_CLASSES - 1);
    for (int kind = 0; kind < KINDS; kind++) begin
      kind_head[kind]  = (count_q[kind] == '0) ? job_i : jobs_q[kind][head_q[kind]];
      kind_valid[kind] = count_q[kind] != '0 || push[kind];
    end
  end

  // A refused read is repeated unchanged, so class 3 takes over only after a
  // granted beat
  assign upper_turn = hold_q ? hold_upper_q : kind_valid[UPPER];
  assign head = upper_turn ? kind_head[UPPER] : kind_head[LOWER];
  assign beat = upper_turn ? beat_q[UPPER] : beat_q[LOWER];

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      grant[kind] = rd_valid_o && rd_ready_i && (upper_turn == (kind == UPPER));
      pop[kind]   = grant[kind] && rd_last_o;
    end
  end

  // Job queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      beat_q <= '0;
      load_q <= '0;
      hold_q <= 1'b0;
      hold_upper_q <= 1'b0;
    end else begin
      hold_q <= rd_valid_o && !rd_ready_i;
      hold_upper_q <= upper_turn;
      for (int kind = 0; kind < KINDS; kind++) begin
        if (push[kind]) begin
          tail_q[kind] <= tail_q[kind] + 1'b1;
        end
        if (pop[kind]) begin
          head_q[kind] <= head_q[kind] + 1'b1;
          beat_q[kind] <= '0;
        end else if (grant[kind]) begin
          beat_q[kind] <= beat_q[kind] + 1'b1;
        end
        count_q[kind] <= count_q[kind] + JOB_CNT_W'(push[kind]) - JOB_CNT_W'(pop[kind]);
      end
      load_q <= load_q + (push_i ? LOAD_W'(job_i.beats_m1) + LOAD_W'(1) : '0) - LOAD_W'(|grant);
    end
  end

  // Job entries
  job_t [KINDS-1:0][JOB_DEPTH-1:0] jobs_d;
  logic jobs_en;
  logic jobs_clk;

  always_comb begin
    jobs_d = jobs_q;
    for (int kind = 0; kind < KINDS; kind++) begin
      if (push[kind]) begin
        jobs_d[kind][tail_q[kind]] = job_i;
      end
    end
  end

  assign jobs_en = push_i || !rst_ni;

  lfa_clk_gate u_jobs_gate (
      .clk_i    (clk_i),
      .en_i     (jobs_en),
      .test_en_i(1'b0),
      .gclk_o   (jobs_clk)
  );

  always_ff @(posedge jobs_clk) begin
    jobs_q <= jobs_d;
  end

  assign load_o = load_q;
  assign done_o = |pop;
  assign done_link_o = head.link;

  // Read requests
  assign rd_valid_o = |kind_valid;
  assign rd_slot_o = head.slot;
  assign rd_beat_o = beat;
  assign rd_last_o = beat == head.beats_m1;
  assign rd_class_o = head.cls;

  // Data return, exactly IBUF_DEQ_LAT cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      pend_link_q  <= '0;
      pend_row_q   <= '0;
    end else begin
      pend_valid_q <= {pend_valid_q[IBUF_DEQ_LAT-2:0], |grant};
      pend_link_q  <= {pend_link_q[IBUF_DEQ_LAT-2:0], head.link};
      pend_row_q   <= {pend_row_q[IBUF_DEQ_LAT-2:0], {upper_turn, head.row + REGION_W'(beat)}};
    end
  end

  assign wr_valid_o = pend_valid_q[IBUF_DEQ_LAT-1] && rd_data_valid_i;
  assign wr_link_o  = pend_link_q[IBUF_DEQ_LAT-1];
  assign wr_row_o   = pend_row_q[IBUF_DEQ_LAT-1];
  assign wr_data_o  = rd_data_i;

  // Assertions
  `LFA_ASSERT_HANDSHAKE(a_rd, rd_valid_o, rd_ready_i, {rd_slot_o, rd_beat_o, rd_last_o, rd_class_o
                        }, clk_i, rst_ni)
  for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind_check
    `LFA_ASSERT(a_jobs_no_overflow,
                !(push[kind] && !pop[kind] && count_q[kind] == JOB_CNT_W'(JOB_DEPTH)), clk_i,
                rst_ni)
    `LFA_ASSERT(a_jobs_bound, count_q[kind] <= JOB_CNT_W'(JOB_BOUND), clk_i, rst_ni)
  end
  `LFA_ASSERT(a_data_on_time, rd_data_valid_i == pend_valid_q[IBUF_DEQ_LAT-1], clk_i, rst_ni)
  `LFA_ASSERT(a_jobs_gate, !jobs_en |-> jobs_d == jobs_q, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_ni)
  `LFA_COVER(c_upper_overtakes, kind_valid[UPPER] && count_q[LOWER] != '0 && beat_q[LOWER] != '0,
             clk_i, rst_ni)

endmodule
