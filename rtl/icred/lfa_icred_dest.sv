// Per-destination state: peer enable, synchronisation, epoch, restart requests,
// guard time and the cells between pick and commit. Restarts, adopts and
// disables of a destination are applied here once it has drained, and a
// disabled destination's VOQs are flushed in ibuf one class at a time.
// Clearing CTRL.enable unsynchronises every peer and restarts each one once it
// has drained, but keeps the queued cells.

`include "lfa_assert.svh"

module lfa_icred_dest
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                   clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   enable_i,
    input  logic   [NUM_NODES-1:0] peer_mask_i,
    input  timer_t                 guard_time_i,
    input  now_t                   now_i,
    // traffic
    input  logic                   enq_valid_i,
    input  voq_t                   enq_voq_i,
    input  logic                   pick_valid_i,
    input  voq_t                   pick_voq_i,
    input  logic                   cm_valid_i,
    input  voq_t                   cm_voq_i,
    input  logic                   ret_flight_i,
    // grant stage
    input  logic                   kill_i,
    input  logic                   apply_i,
    input  logic                   adopt_i,
    input  logic                   adopt_return_i,
    input  node_t                  grant_node_i,
    input  epoch_t                 grant_epoch_i,
    // walker and report stage
    input  logic                   walk_restart_i,
    input  logic                   walk_guard_end_i,
    input  node_t                  walk_node_i,
    input  logic                   restart_taken_i,
    input  node_t                  taken_node_i,
    input  logic                   restart_again_i,
    input  node_t                  restart_node_i,
    // state
    output logic   [NUM_NODES-1:0] peer_en_o,
    output logic                   holdoff_done_o,
    output logic   [NUM_NODES-1:0] sync_o,
    output epoch_t [NUM_NODES-1:0] epoch_o,
    output logic   [NUM_NODES-1:0] c3_return_o,
    output logic   [NUM_NODES-1:0] guard_on_o,
    output now_t   [NUM_NODES-1:0] gstamp_o,
    output logic   [NUM_NODES-1:0] quiet_o,
    output logic   [NUM_NODES-1:0] drained_o,
    output logic   [NUM_NODES-1:0] rst_req_o,
    // destination-wide change
    output logic                   ap_valid_o,
    output node_t                  ap_node_o,
    output apply_e                 ap_kind_o,
    // ibuf flush
    output logic                   flush_valid_o,
    output voq_t                   flush_voq_o,
    input  logic                   flush_ready_i,
    output logic                   flush_hit_o
);

  logic [NUM_NODES-1:0] peer_en_q;
  logic enable_q;
  logic [NUM_NODES-1:0] off_pend_q;
  now_t holdoff_q;
  logic holdoff_done_q;
  logic [NUM_NODES-1:0] sync_q;
  epoch_t [NUM_NODES-1:0] epoch_q;
  logic [NUM_NODES-1:0] c3_return_q;
  logic [NUM_NODES-1:0] rst_pend_q;
  logic [NUM_NODES-1:0] guard_on_q;
  now_t [NUM_NODES-1:0] gstamp_q;
  logic [NUM_NODES-1:0] dis_pend_q;
  logic [NUM_NODES-1:0] flush_pend_q;
  flight_t [NUM_NODES-1:0] flight_q;
  logic [NUM_NODES-1:0] drained;
  node_t cm_node;
  node_t pick_node;

  assign cm_node   = voq_node(cm_voq_i);
  assign pick_node = voq_node(pick_voq_i);

  // A destination has drained when nothing of it sits between pick and commit
  always_comb begin
    for (int node = 0; node < NUM_NODES; node++) begin
      quiet_o[node] = flight_q[node] == '0;
      drained[node] = quiet_o[node] && !ret_flight_i &&
          !(pick_valid_i && (pick_node == node_t'(node)));
    end
  end

  // Restart, adopt or disable
  logic dis_found;
  node_t dis_node;
  logic [NUM_NODES-1:0] dis_reqs;
  logic off_found;
  node_t off_node;
  logic [NUM_NODES-1:0] off_reqs;
  logic [NUM_NODES-1:0] rst_req;

  assign dis_reqs = dis_pend_q & ~peer_en_q & drained;
  assign off_reqs = off_pend_q & peer_en_q & drained;
  assign rst_req  = rst_pend_q & peer_en_q & ~sync_q & {NUM_NODES{holdoff_done_q}};

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_dis_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (dis_reqs),
      .last_i ('0),
      .valid_o(dis_found),
      .idx_o  (dis_node)
  );

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_off_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (off_reqs),
      .last_i ('0),
      .valid_o(off_found),
      .idx_o  (off_node)
  );

  // The grant stage goes first because it applies in the cycle it asks
  always_comb begin
    ap_valid_o = apply_i || dis_found || off_found;
    ap_node_o  = off_node;
    ap_kind_o  = APPLY_RESTART;
    if (apply_i) begin
      ap_node_o = grant_node_i;
      ap_kind_o = adopt_i ? APPLY_ADOPT : APPLY_RESTART;
    end else if (dis_found) begin
      ap_node_o = dis_node;
      ap_kind_o = APPLY_DISABLE;
    end
  end

  // Peer flush
  logic   flush_active_q;
  node_t  flush_node_q;
  class_t flush_class_q;
  logic   flush_found;
  node_t  flush_pick;

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_flush_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (flush_pend_q),
      .last_i ('0),
      .valid_o(flush_found),
      .idx_o  (flush_pick)
  );

  assign flush_valid_o = flush_active_q;
  assign flush_voq_o   = voq_of(flush_node_q, flush_class_q);
  assign flush_hit_o   = flush_active_q && flush_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= 1'b0;
      flush_node_q   <= '0;
      flush_class_q  <= '0;
    end else if (!flush_active_q) begin
      if (flush_found) begin
        flush_active_q <= 1'b1;
        flush_node_q   <= flush_pick;
        flush_class_q  <= '0;
      end
    end else if (flush_ready_i) begin
      flush_class_q <= flush_class_q + class_t'(1);
      if (flush_class_q == 2'd3) begin
        flush_active_q <= 1'b0;
      end
    end
  end

  // State
  logic [NUM_NODES-1:0] peer_fall;
  logic [NUM_NODES-1:0] peer_rise;
  logic enable_fall;

  assign peer_fall   = peer_en_q & ~peer_mask_i;
  assign peer_rise   = ~peer_en_q & peer_mask_i;
  assign enable_fall = enable_q && !enable_i;

  logic [NUM_NODES-1:0] peer_en_d;
  now_t holdoff_d;
  logic holdoff_done_d;
  logic [NUM_NODES-1:0] sync_d;
  epoch_t [NUM_NODES-1:0] epoch_d;
  logic [NUM_NODES-1:0] c3_return_d;
  logic [NUM_NODES-1:0] rst_pend_d;
  logic [NUM_NODES-1:0] off_pend_d;
  logic [NUM_NODES-1:0] guard_on_d;
  now_t [NUM_NODES-1:0] gstamp_d;
  logic [NUM_NODES-1:0] dis_pend_d;
  logic [NUM_NODES-1:0] flush_pend_d;
  flight_t [NUM_NODES-1:0] flight_d;
  logic flush_take;
  logic flush_mark;

  assign flush_take = !flush_active_q && flush_found;
  // Checked against the live mask, as seg is, because our copy lags a cycle
  assign flush_mark = enq_valid_i && !peer_mask_i[voq_node(enq_voq_i)];

  always_comb begin
    peer_en_d = peer_mask_i;

    // Hold-off after our own reset
    holdoff_d = holdoff_q;
    holdoff_done_d = holdoff_done_q;
    if (!holdoff_done_q) begin
      holdoff_d = holdoff_q + now_t'(1);
      if (holdoff_q >= {guard_time_i, 1'b0}) begin
        holdoff_done_d = 1'b1;
      end
    end

    // Cells between pick and commit
    for (int node = 0; node < NUM_NODES; node++) begin
      flight_d[node] = flight_q[node] +
          flight_t'(pick_valid_i && (pick_node == node_t'(node))) -
          flight_t'(cm_valid_i && (cm_node == node_t'(node)));
    end

    // Peers enabled and disabled
    sync_d       = sync_q & ~peer_fall;
    dis_pend_d   = (dis_pend_q | peer_fall) & ~peer_rise;
    rst_pend_d   = (rst_pend_q & ~peer_fall) | peer_rise;
    off_pend_d   = (off_pend_q | (peer_en_q & {NUM_NODES{enable_fall}})) & ~peer_fall;
    guard_on_d   = guard_on_q;
    flush_pend_d = flush_pend_q;
    epoch_d      = epoch_q;
    c3_return_d  = c3_return_q;
    gstamp_d     = gstamp_q;

    if (kill_i) begin
      sync_d[grant_node_i] = 1'b0;
    end
    if (restart_taken_i) begin
      rst_pend_d[taken_node_i] = 1'b0;
    end
    if (walk_restart_i) begin
      rst_pend_d[walk_node_i] = 1'b1;
    end
    if (restart_again_i) begin
      rst_pend_d[restart_node_i] = 1'b1;
    end
    if (walk_guard_end_i) begin
      guard_on_d[walk_node_i] = 1'b0;
    end
    if (!flush_active_q && flush_found) begin
      flush_pend_d[flush_pick] = 1'b0;
    end
    if (flush_mark) begin
      flush_pend_d[voq_node(enq_voq_i)] = 1'b1;
    end

    if (ap_valid_o) begin
      case (ap_kind_o)
        APPLY_ADOPT: begin
          sync_d[ap_node_o]      = 1'b1;
          epoch_d[ap_node_o]     = grant_epoch_i;
          c3_return_d[ap_node_o] = adopt_return_i;
          guard_on_d[ap_node_o]  = 1'b1;
          gstamp_d[ap_node_o]    = now_i;
          rst_pend_d[ap_node_o]  = 1'b0;
        end
        APPLY_RESTART: begin
          sync_d[ap_node_o]     = 1'b0;
          guard_on_d[ap_node_o] = 1'b0;
          rst_pend_d[ap_node_o] = 1'b1;
          off_pend_d[ap_node_o] = 1'b0;
        end
        default: begin
          sync_d[ap_node_o]       = 1'b0;
          guard_on_d[ap_node_o]   = 1'b0;
          rst_pend_d[ap_node_o]   = 1'b0;
          off_pend_d[ap_node_o]   = 1'b0;
          dis_pend_d[ap_node_o]   = 1'b0;
          flush_pend_d[ap_node_o] = 1'b1;
        end
      endcase
    end

    // No peer is synchronised while the block is disabled or its restart waits. The
    // walker's repeats would set rst_pend meanwhile, and a RESTART must not go out before
    // that restart has zeroed the counters.
    sync_d = sync_d & ~off_pend_d;
    rst_pend_d = rst_pend_d & ~off_pend_d;
    if (!enable_i) begin
      sync_d = '0;
    end
  end

  // Three gates: the hold-off counter until it ends, the epoch, stamp and class 3
  // return bit of an adopt, and the flags and flight counts on any event that can
  // move them. The walker reports a guard end on every class-0 visit, so only one
  // that clears a guard opens the gate.
  logic holdoff_en;
  logic holdoff_clk;
  logic stamp_en;
  logic stamp_clk;
  logic flag_en;
  logic flag_clk;

  assign holdoff_en = !holdoff_done_q || !rst_ni;
  assign stamp_en = (ap_valid_o && (ap_kind_o == APPLY_ADOPT)) || !rst_ni;
  assign flag_en = (peer_mask_i != peer_en_q) || (enable_i != enable_q) || pick_valid_i ||
      cm_valid_i || kill_i ||
      restart_taken_i || walk_restart_i || restart_again_i ||
      (walk_guard_end_i && guard_on_q[walk_node_i]) || flush_take ||
      flush_mark || ap_valid_o || !rst_ni;

  lfa_clk_gate u_holdoff_gate (
      .clk_i    (clk_i),
      .en_i     (holdoff_en),
      .test_en_i(1'b0),
      .gclk_o   (holdoff_clk)
  );

  lfa_clk_gate u_stamp_gate (
      .clk_i    (clk_i),
      .en_i     (stamp_en),
      .test_en_i(1'b0),
      .gclk_o   (stamp_clk)
  );

  lfa_clk_gate u_flag_gate (
      .clk_i    (clk_i),
      .en_i     (flag_en),
      .test_en_i(1'b0),
      .gclk_o   (flag_clk)
  );

  always_ff @(posedge holdoff_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q      <= '0;
      holdoff_done_q <= 1'b0;
    end else begin
      holdoff_q      <= holdoff_d;
      holdoff_done_q <= holdoff_done_d;
    end
  end

  always_ff @(posedge stamp_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      gstamp_q    <= '0;
      c3_return_q <= '0;
    end else begin
      epoch_q     <= epoch_d;
      gstamp_q    <= gstamp_d;
      c3_return_q <= c3_return_d;
    end
  end

  always_ff @(posedge flag_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_en_q    <= '0;
      enable_q     <= 1'b0;
      sync_q       <= '0;
      rst_pend_q   <= '0;
      off_pend_q   <= '0;
      guard_on_q   <= '0;
      dis_pend_q   <= '0;
      flush_pend_q <= '0;
      flight_q     <= '0;
    end else begin
      peer_en_q    <= peer_en_d;
      enable_q     <= enable_i;
      sync_q       <= sync_d;
      rst_pend_q   <= rst_pend_d;
      off_pend_q   <= off_pend_d;
      guard_on_q   <= guard_on_d;
      dis_pend_q   <= dis_pend_d;
      flush_pend_q <= flush_pend_d;
      flight_q     <= flight_d;
    end
  end

  assign peer_en_o = peer_en_q;
  assign holdoff_done_o = holdoff_done_q;
  assign sync_o = sync_q;
  assign epoch_o = epoch_q;
  assign c3_return_o = c3_return_q;
  assign guard_on_o = guard_on_q;
  assign gstamp_o = gstamp_q;
  assign drained_o = drained;
  assign rst_req_o = rst_req;

  `LFA_ASSERT(a_holdoff_gate,
              !holdoff_en |-> (holdoff_d == holdoff_q) && (holdoff_done_d == holdoff_done_q),
              clk_i, rst_ni)
  `LFA_ASSERT(
      a_stamp_gate,
      !stamp_en |-> (epoch_d == epoch_q) && (gstamp_d == gstamp_q) && (c3_return_d == c3_return_q),
      clk_i, rst_ni)
  `LFA_ASSERT(
      a_flag_gate,
      !flag_en |-> (peer_en_d == peer_en_q) && (enable_i == enable_q) && (sync_d == sync_q) && (rst_pend_d == rst_pend_q) && (off_pend_d == off_pend_q) && (guard_on_d == guard_on_q) && (dis_pend_d == dis_pend_q) && (flush_pend_d == flush_pend_q) && (flight_d == flight_q),
      clk_i, rst_ni)
  `LFA_ASSERT_HANDSHAKE(a_flush_hs, flush_valid_o, flush_ready_i, flush_voq_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_flush_known, flush_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_apply_quiet, ap_valid_o |-> drained[ap_node_o], clk_i, rst_ni)
  `LFA_ASSERT(a_restart_after_holdoff, |rst_req |-> holdoff_done_q, clk_i, rst_ni)
  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node_checks
    `LFA_ASSERT(a_flight_bound, flight_q[node] <= flight_t'(8), clk_i, rst_ni)
  end
  // The walker clears a guard bit within a lap of the guard time, so with one stamp bit more
  // than a timer a set bit's age never wraps
  `LFA_ASSERT(
      a_guard_age,
      guard_on_q[walk_node_i] |-> 32'(now_t'(now_i - gstamp_q[walk_node_i])) < (1 << TIMER_W) + NUM_VOQ,
      clk_i, rst_ni)
  `LFA_ASSERT(a_off_unsync, !enable_q |-> (sync_q == '0), clk_i, rst_ni)
  `LFA_ASSERT(a_off_no_restart, (rst_req & off_pend_q) == '0, clk_i, rst_ni)
  `LFA_COVER(c_off_apply, ap_valid_o && !apply_i && !dis_found, clk_i, rst_ni)
  `LFA_COVER(c_restart_apply, ap_valid_o && (ap_kind_o == APPLY_RESTART), clk_i, rst_ni)
  `LFA_COVER(c_adopt_apply, ap_valid_o && (ap_kind_o == APPLY_ADOPT), clk_i, rst_ni)
  `LFA_COVER(c_disable_apply, ap_valid_o && (ap_kind_o == APPLY_DISABLE), clk_i, rst_ni)

endmodule
