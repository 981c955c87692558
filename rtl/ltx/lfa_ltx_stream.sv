// One ibuf read stream: slot reads for committed data cells, in commit order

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

  job_t [JOB_DEPTH-1:0] jobs_q;
  logic [JOB_PTR_W-1:0] head_q;
  logic [JOB_PTR_W-1:0] tail_q;
  logic [JOB_CNT_W-1:0] count_q;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic [LOAD_W-1:0] load_q;
  job_t head;
  logic grant;
  logic pop;

  // Beats granted, waiting for their data
  logic [IBUF_DEQ_LAT-1:0] pend_valid_q;
  logic [IBUF_DEQ_LAT-1:0][LINK_IDX_W-1:0] pend_link_q;
  logic [IBUF_DEQ_LAT-1:0][ROW_W-1:0] pend_row_q;

  // An empty queue shows the job being pushed, so the first read goes out in
  // the cycle after the commit
  assign head  = (count_q == '0) ? job_i : jobs_q[head_q];
  assign grant = rd_valid_o && rd_ready_i;
  assign pop   = grant && rd_last_o;

  // Job queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      beat_q  <= '0;
      load_q  <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
        beat_q <= '0;
      end else if (grant) begin
        beat_q <= beat_q + 1'b1;
      end
      count_q <= count_q + JOB_CNT_W'(push_i) - JOB_CNT_W'(pop);
      load_q  <= load_q + (push_i ? LOAD_W'(job_i.beats_m1) + LOAD_W'(1) : '0) - LOAD_W'(grant);
    end
  end

  // Job entries
  job_t [JOB_DEPTH-1:0] jobs_d;
  logic jobs_en;
  logic jobs_clk;

  always_comb begin
    jobs_d = jobs_q;
    if (push_i) begin
      jobs_d[tail_q] = job_i;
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
  assign done_o = pop;
  assign done_link_o = head.link;

  // Read requests
  assign rd_valid_o = count_q != '0 || push_i;
  assign rd_slot_o = head.slot;
  assign rd_beat_o = beat_q;
  assign rd_last_o = beat_q == head.beats_m1;
  assign rd_class_o = head.cls;

  // Data return, exactly IBUF_DEQ_LAT cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      pend_link_q  <= '0;
      pend_row_q   <= '0;
    end else begin
      pend_valid_q <= {pend_valid_q[IBUF_DEQ_LAT-2:0], grant};
      pend_link_q  <= {pend_link_q[IBUF_DEQ_LAT-2:0], head.link};
      pend_row_q   <= {pend_row_q[IBUF_DEQ_LAT-2:0], head.row + ROW_W'(beat_q)};
    end
  end

  assign wr_valid_o = pend_valid_q[IBUF_DEQ_LAT-1] && rd_data_valid_i;
  assign wr_link_o  = pend_link_q[IBUF_DEQ_LAT-1];
  assign wr_row_o   = pend_row_q[IBUF_DEQ_LAT-1];
  assign wr_data_o  = rd_data_i;

  // Assertions
  `LFA_ASSERT_HANDSHAKE(a_rd, rd_valid_o, rd_ready_i, {rd_slot_o, rd_beat_o, rd_last_o, rd_class_o
                        }, clk_i, rst_ni)
  `LFA_ASSERT(a_jobs_no_overflow, !(push_i && !pop && count_q == JOB_CNT_W'(JOB_DEPTH)), clk_i,
              rst_ni)
  `LFA_ASSERT(a_jobs_bound, count_q <= JOB_CNT_W'(JOB_BOUND), clk_i, rst_ni)
  `LFA_ASSERT(a_data_on_time, rd_data_valid_i == pend_valid_q[IBUF_DEQ_LAT-1], clk_i, rst_ni)
  `LFA_ASSERT(a_jobs_gate, !jobs_en |-> jobs_d == jobs_q, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_ni)

endmodule
