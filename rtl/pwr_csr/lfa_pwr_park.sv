// Park controller. It holds the target link count T and asks ltx to park
// every link beyond the T lowest-numbered available ones, all in the same
// cycle so that their drains run in parallel. T rises to the unpark count at
// once and falls to the park count only after cell_wait has been quiet for the
// unpark wait. When cells in credit start to keep waiting, T jumps once to the
// links that the host ingress load needs, so a backlog left by a burst that
// has ended drains on the links already active.
//
// The backlog score counts up in cycles with a cell waiting and down in
// cycles with no cell offered, so the cycle in which a link takes a cell does
// not restart it. Its limit of four unpark waits lies above the longest wait
// that one 64 KB packet causes on two links. The score clears once cell_wait
// has been quiet for the unpark wait.

`include "lfa_assert.svh"

module lfa_pwr_park
  import lfa_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      auto_park_i,
    input  timer_t                    unpark_wait_i,
    input  logic      [NUM_LINKS-1:0] park_mask_i,
    input  link_cnt_t                 links_up_i,
    input  link_cnt_t                 links_down_i,
    input  logic                      cell_wait_i,
    input  logic                      cell_offer_i,
    input  logic      [NUM_LINKS-1:0] link_up_i,
    input  link_cnt_t                 links_host_i,
    output link_cnt_t                 target_o,
    output logic      [NUM_LINKS-1:0] park_req_o
);

  localparam link_cnt_t ALL_LINKS = link_cnt_t'(NUM_LINKS);
  localparam int unsigned SCORE_SHIFT = 2;
  localparam int unsigned SCORE_W = TIMER_W + SCORE_SHIFT + 1;

  typedef logic [SCORE_W-1:0] score_t;

  logic                      wait_q;
  timer_t                    run_d;
  timer_t                    run_q;
  logic                      run_done;
  logic                      run_en;
  logic                      run_clk;
  logic                      wait_long;
  logic                      calm_long;
  score_t                    score_limit;
  score_t                    score_d;
  score_t                    score_q;
  logic                      score_en;
  logic                      score_clk;
  logic                      backlog_long;
  logic                      report;
  logic                      report_q;
  link_cnt_t                 links_keep;
  link_cnt_t                 target_d;
  link_cnt_t                 target_q;
  logic      [NUM_LINKS-1:0] available;
  logic      [NUM_LINKS-1:0] kept;
  logic      [NUM_LINKS-1:0] park_req_q;

  // How long cell_wait has held its value
  assign run_done = run_q >= unpark_wait_i;
  assign run_d = (cell_wait_i != wait_q) ? timer_t'(1) : (run_done ? run_q : run_q + 1'b1);
  assign run_en = (cell_wait_i != wait_q) || !run_done || !rst_ni;

  // Gates stay open in reset so that flops behind them reset even when rst_ni
  // never falls, as at the start of a simulation
  lfa_clk_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_en),
      .test_en_i(1'b0),
      .gclk_o   (run_clk)
  );

  always_ff @(posedge run_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      run_q  <= '0;
    end else begin
      wait_q <= cell_wait_i;
      run_q  <= run_d;
    end
  end

  assign wait_long = wait_q && run_done;
  assign calm_long = !wait_q && run_done;

  // Backlog score, held at one above its limit
  assign score_limit = score_t'(unpark_wait_i) << SCORE_SHIFT;
  assign backlog_long = score_q > score_limit;

  always_comb begin
    score_d = score_q;
    if (cell_wait_i) begin
      if (!backlog_long) begin
        score_d = score_q + 1'b1;
      end
    end else if (calm_long) begin
      score_d = '0;
    end else if (!cell_offer_i && score_q != '0) begin
      score_d = score_q - 1'b1;
    end
  end

  assign score_en = (score_d != score_q) || !rst_ni;

  lfa_clk_gate u_score_gate (
      .clk_i    (clk_i),
      .en_i     (score_en),
      .test_en_i(1'b0),
      .gclk_o   (score_clk)
  );

  always_ff @(posedge score_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      score_q <= '0;
    end else begin
      score_q <= score_d;
    end
  end

  // Backlog report, acted on in its first cycle only
  assign report = wait_long || backlog_long;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= 1'b0;
    end else begin
      report_q <= report;
    end
  end

  // Target link count
  assign links_keep = (links_host_i > links_down_i) ? links_host_i : links_down_i;

  always_comb begin
    target_d = target_q;
    if (!auto_park_i) begin
      target_d = ALL_LINKS;
    end else if (report && !report_q && target_q < links_host_i) begin
      target_d = links_host_i;
    end else if (target_q < links_up_i) begin
      target_d = links_up_i;
    end else if (target_q > links_keep && calm_long && score_q == '0) begin
      target_d = links_keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= ALL_LINKS;
    end else begin
      target_q <= target_d;
    end
  end

  // Keep the T lowest-numbered available links; links that are down count as parked
  assign available = link_up_i & ~park_mask_i;

  always_comb begin
    link_cnt_t rank;
    rank = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      kept[link] = available[link] && (rank < target_q);
      rank = rank + link_cnt_t'(available[link]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_req_q <= '0;
    end else begin
      park_req_q <= link_up_i & ~kept;
    end
  end

  assign target_o   = target_q;
  assign park_req_o = park_req_q;

  `LFA_ASSERT(target_in_range, target_q <= ALL_LINKS && target_q >= link_cnt_t'(MIN_LINKS_FLOOR),
              clk_i, rst_ni)
  `LFA_ASSERT_NEXT(manual_keeps_all, !auto_park_i, target_q == ALL_LINKS, clk_i, rst_ni)
  `LFA_ASSERT(park_only_up_links, (park_req_q & ~$past(link_up_i)) == '0, clk_i, rst_ni)
  `LFA_ASSERT(auto_keeps_minimum, park_mask_i == '0 && $countones(link_up_i)
                                  >= MIN_LINKS_FLOOR |-> $countones(kept) >= MIN_LINKS_FLOOR,
              clk_i, rst_ni)
  `LFA_ASSERT(score_bound, score_d <= score_q || score_d <= score_limit + 1'b1, clk_i, rst_ni)
  `LFA_ASSERT(wait_implies_offer, !cell_wait_i || cell_offer_i, clk_i, rst_ni)
  `LFA_COVER(unpark_on_backlog,
             backlog_long && !wait_long && !report_q && auto_park_i && target_q < links_host_i,
             clk_i, rst_ni)
  `LFA_COVER(backlog_without_host_load,
             report && !report_q && auto_park_i && target_q >= links_host_i && target_q < ALL_LINKS,
             clk_i, rst_ni)
  `LFA_ASSERT_NEXT(calm_clears_score, !cell_wait_i && calm_long, score_q == '0, clk_i, rst_ni)
  `LFA_COVER(score_cleared_when_calm, calm_long && !cell_wait_i && score_q != '0, clk_i, rst_ni)
  `LFA_COVER(all_surplus_at_once, $countones(park_req_q & ~$past(park_req_q)) > 1, clk_i, rst_ni)

endmodule
