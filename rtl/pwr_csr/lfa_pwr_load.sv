// Link load monitor. Every cycle we take the larger of the words sent and the
// words received over all links, smooth it over about 2^(k-6) cycles, and fold
// that into an exponential average over about 2^k cycles (acc += x - acc >> k),
// so no divide is needed. While the smoothed load is below the average, the
// average falls 32 times as fast, so a phase of full load is forgotten within
// the park time. The average is then compared with n times the park and unpark
// thresholds for every link count n at once, which gives the smallest link count
// that keeps the load under each threshold. A third average, of the host
// ingress beats over 2^(k-5) cycles, gives the links that the offered load
// needs, which is what a backlog unpark brings back.

`include "lfa_assert.svh"

module lfa_pwr_load
  import lfa_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic      [   NUM_LINKS-1:0] link_tx_word_i,
    input  logic      [   NUM_LINKS-1:0] link_rx_word_i,
    input  logic      [LOAD_SHIFT_W-1:0] load_shift_i,
    input  logic      [             7:0] park_load_i,
    input  logic      [             7:0] unpark_load_i,
    input  link_cnt_t                    min_links_i,
    input  logic                         host_beat_i,
    output logic      [ LINK_LOAD_W-1:0] load_o,
    output link_cnt_t                    links_up_o,
    output link_cnt_t                    links_down_o,
    output link_cnt_t                    links_host_o
);

  localparam int unsigned SAMPLE_FRAC = 8;
  localparam int unsigned FALL_STEP = 5;
  localparam int unsigned SHORT_STEP = 6;
  localparam logic [LINK_LOAD_W-1:0] LOAD_MAX = '1;

  // A host beat in 1/256 link words, with the two header words of a 32-word cell
  localparam int unsigned CELL_LOAD = 256 * 34 / 32;
  localparam int unsigned HOST_BEAT_LOAD = BEAT_BYTES / LINK_BYTES * CELL_LOAD;

  typedef logic [LOAD_ACC_W-1:0] acc_t;

  link_cnt_t                    sample_d;
  link_cnt_t                    sample_q;
  acc_t                         acc_d;
  acc_t                         acc_q;
  acc_t                         acc_shifted;
  acc_t                         acc_decay;
  logic      [LOAD_SHIFT_W-1:0] fall_shift;
  logic      [LOAD_SHIFT_W-1:0] gain_shift;
  logic      [LOAD_SHIFT_W-1:0] short_shift;
  acc_t                         short_d;
  acc_t                         short_q;
  acc_t                         short_load;
  logic                         short_en;
  logic                         short_clk;
  logic                         falling;
  logic      [ LINK_LOAD_W-1:0] load_d;
  logic      [ LINK_LOAD_W-1:0] load_q;
  logic                         acc_en;
  logic                         load_en;
  logic                         acc_clk;
  logic                         load_clk;
  logic      [     NUM_LINKS:1] above_up;
  logic      [     NUM_LINKS:1] above_down;
  link_cnt_t                    links_up_d;
  link_cnt_t                    links_down_d;
  link_cnt_t                    links_up_q;
  link_cnt_t                    links_down_q;
  link_cnt_t                    floor_links;
  logic                         host_sample_q;
  acc_t                         host_d;
  acc_t                         host_q;
  acc_t                         host_load;
  logic                         host_en;
  logic                         host_clk;
  logic      [     NUM_LINKS:1] above_host;
  link_cnt_t                    links_host_q;

  // Words this cycle
  always_comb begin
    link_cnt_t tx_words;
    link_cnt_t rx_words;
    tx_words = link_cnt_t'($countones(link_tx_word_i));
    rx_words = link_cnt_t'($countones(link_rx_word_i));
    sample_d = (tx_words > rx_words) ? tx_words : rx_words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q      <= '0;
      host_sample_q <= 1'b0;
    end else begin
      sample_q      <= sample_d;
      host_sample_q <= host_beat_i;
    end
  end

  // Short average of the sample, which takes out the cell-by-cell noise
  assign short_shift = (load_shift_i > LOAD_SHIFT_W'(SHORT_STEP)) ?
      load_shift_i - LOAD_SHIFT_W'(SHORT_STEP) : '0;
  assign short_d = short_q + (acc_t'(sample_q) << SAMPLE_FRAC) - (short_q >> short_shift);
  assign short_load = short_q >> short_shift;

  // Long average, with the time constant 2^(k-5) while the short average is
  // below it. Its input is scaled up by the same factor, so both settle on the
  // same value.
  assign acc_shifted = acc_q >> load_shift_i;
  assign fall_shift = (load_shift_i > LOAD_SHIFT_W'(FALL_STEP)) ?
      load_shift_i - LOAD_SHIFT_W'(FALL_STEP) : '0;
  assign falling = short_load < acc_t'(load_q);
  assign acc_decay = falling ? (acc_q >> fall_shift) : acc_shifted;
  assign gain_shift = falling ? (load_shift_i - fall_shift) : '0;
  assign acc_d = acc_q + (short_load << gain_shift) - acc_decay;

  // Gates stay open in reset so that flops behind them reset even when rst_ni
  // never falls, as at the start of a simulation

  // The accumulators stop moving once their input and decay cancel
  assign short_en = (short_d != short_q) || !rst_ni;
  assign acc_en = (acc_d != acc_q) || !rst_ni;

  lfa_clk_gate u_short_gate (
      .clk_i    (clk_i),
      .en_i     (short_en),
      .test_en_i(1'b0),
      .gclk_o   (short_clk)
  );

  always_ff @(posedge short_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      short_q <= '0;
    end else begin
      short_q <= short_d;
    end
  end

  lfa_clk_gate u_acc_gate (
      .clk_i    (clk_i),
      .en_i     (acc_en),
      .test_en_i(1'b0),
      .gclk_o   (acc_clk)
  );

  always_ff @(posedge acc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_d;
    end
  end

  assign load_d = (acc_shifted > acc_t'(LOAD_MAX)) ? LOAD_MAX : LINK_LOAD_W'(acc_shifted);
  assign load_en = (load_d != load_q) || !rst_ni;

  // Host load over 2^(k-5), in the units of the link load
  assign host_d = host_q + (host_sample_q ? acc_t'(HOST_BEAT_LOAD) : '0) - (host_q >> fall_shift);
  assign host_load = host_q >> fall_shift;
  assign host_en = (host_d != host_q) || !rst_ni;

  lfa_clk_gate u_host_gate (
      .clk_i    (clk_i),
      .en_i     (host_en),
      .test_en_i(1'b0),
      .gclk_o   (host_clk)
  );

  always_ff @(posedge host_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q <= '0;
    end else begin
      host_q <= host_d;
    end
  end

  lfa_clk_gate u_load_gate (
      .clk_i    (clk_i),
      .en_i     (load_en),
      .test_en_i(1'b0),
      .gclk_o   (load_clk)
  );

  always_ff @(posedge load_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q <= load_d;
    end
  end

  // Link counts: n links are enough when load <= n * threshold
  always_comb begin
    for (int n = 1; n <= NUM_LINKS; n++) begin
      above_up[n]   = 32'(load_q) > n * 32'(unpark_load_i);
      above_down[n] = 32'(load_q) > n * 32'(park_load_i);
      above_host[n] = 32'(host_load) > n * 32'(unpark_load_i);
    end
  end

  assign floor_links = (min_links_i < link_cnt_t'(MIN_LINKS_FLOOR)) ?
      link_cnt_t'(MIN_LINKS_FLOOR) : min_links_i;

  function automatic link_cnt_t clamp_links(link_cnt_t needed, link_cnt_t floor);
    link_cnt_t limited;
    limited = (needed > link_cnt_t'(NUM_LINKS)) ? link_cnt_t'(NUM_LINKS) : needed;
    return (limited < floor) ? floor : limited;
  endfunction

  assign links_up_d   = clamp_links(link_cnt_t'($countones(above_up)) + 1'b1, floor_links);
  assign links_down_d = clamp_links(link_cnt_t'($countones(above_down)) + 1'b1, floor_links);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      links_up_q   <= link_cnt_t'(NUM_LINKS);
      links_down_q <= link_cnt_t'(NUM_LINKS);
      links_host_q <= link_cnt_t'(NUM_LINKS);
    end else begin
      links_up_q   <= links_up_d;
      links_down_q <= links_down_d;
      links_host_q <= clamp_links(link_cnt_t'($countones(above_host)) + 1'b1, floor_links);
    end
  end

  assign load_o = load_q;
  assign links_up_o = links_up_q;
  assign links_down_o = links_down_q;
  assign links_host_o = links_host_q;

  `LFA_ASSERT(sample_in_range, sample_q <= link_cnt_t'(NUM_LINKS), clk_i, rst_ni)
  `LFA_ASSERT(shift_in_range, load_shift_i <= LOAD_SHIFT_W'(LOAD_SHIFT_MAX), clk_i, rst_ni)
  `LFA_ASSERT(short_no_wrap, short_q <= (acc_t'(NUM_LINKS) << (SAMPLE_FRAC + LOAD_SHIFT_MAX)),
              clk_i, rst_ni)
  `LFA_ASSERT(acc_no_wrap, acc_q <= (acc_t'(NUM_LINKS) << (SAMPLE_FRAC + LOAD_SHIFT_MAX)), clk_i,
              rst_ni)
  `LFA_ASSERT(host_no_wrap, host_q <= (acc_t'(HOST_BEAT_LOAD) << LOAD_SHIFT_MAX), clk_i, rst_ni)
  `LFA_ASSERT(
      counts_in_range,
      links_up_q <= link_cnt_t'(NUM_LINKS) && links_down_q <= link_cnt_t'(NUM_LINKS) && links_up_q >= link_cnt_t'(MIN_LINKS_FLOOR),
      clk_i, rst_ni)

endmodule
