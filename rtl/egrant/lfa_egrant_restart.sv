// Destination side of the restart protocol. After a hold-off of twice the guard time from
// reset, each enabled peer that is not synchronised is asked to restart until its VOQ_STATE
// with RESTART arrives. Restarts run one at a time, and for each we flush the four contexts
// in rob, wait out the drain time, clear the flow, take the next epoch, place the standing
// class-3 chunks and answer with RESTART_ACK. Standing chunks that the spare rule holds back
// are left to later grants, and the answer carries the lower edge. A RESTART inside the
// window after an answer is a repeat and is answered again, where the window is the smaller
// of our guard time and the one the source sends. A disabled peer goes through the same flush and clear, without the
// epoch, the chunks or the answer.

`include "lfa_assert.svh"

module lfa_egrant_restart
  import lfa_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic   [NUM_NODES-1:0] peer_mask_i,
    input  timer_t                 drain_time_i,
    input  timer_t                 guard_time_i,
    input  timer_t                 resync_period_i,
    input  logic   [          2:0] standing_i,
    // VOQ_STATE in its second pipeline stage
    input  logic                   vs_valid_i,
    input  node_t                  vs_node_i,
    input  epoch_t                 vs_epoch_i,
    input  logic                   vs_restart_i,
    input  timer_t                 vs_guard_i,
    output logic                   vs_update_o,
    // per peer
    output logic   [NUM_NODES-1:0] node_en_o,
    output logic   [NUM_NODES-1:0] node_live_o,
    output logic   [NUM_NODES-1:0] node_wait_o,
    output epoch_t [NUM_NODES-1:0] peer_epoch_o,
    output logic   [NUM_NODES-1:0] peer_sync_o,
    // rob flush
    output logic                   flush_valid_o,
    output node_t                  flush_src_o,
    input  logic                   flush_done_i,
    // standing chunks of the restarted flow
    output logic                   inject_valid_o,
    output node_t                  inject_node_o,
    input  logic                   inject_take_i,
    input  logic                   inject_hold_i,
    output logic                   clear_valid_o,
    output node_t                  clear_node_o,
    // GRANT queue
    output logic   [NUM_NODES-1:0] ack_set_o,
    output logic   [NUM_NODES-1:0] restart_set_o,
    // events
    output logic                   restart_done_o,
    output logic                   restart_repeat_o,
    output logic                   stale_vs_o
);

  // One bit more than a timer, so an age of the largest guard time plus a sweep never wraps
  localparam int unsigned STAMP_W = TIMER_W + 1;
  localparam logic [STAMP_W:0] AGE_LIMIT = (STAMP_W + 1)'((1 << TIMER_W) + NUM_NODES);
  typedef logic [STAMP_W-1:0] stamp_t;

  typedef enum logic [2:0] {
    RS_IDLE,
    RS_START,
    RS_FLUSH,
    RS_WAIT,
    RS_DRAIN,
    RS_ALLOC,
    RS_SETTLE,
    RS_DONE
  } rs_state_e;

  rs_state_e state_q;
  node_t cur_q;
  logic cur_drop_q;
  timer_t count_q;
  logic [2:0] placed_q;

  logic [NUM_NODES-1:0] en;
  logic [NUM_NODES-1:0] en_q;
  logic [NUM_NODES-1:0] sync_q;
  logic [NUM_NODES-1:0] busy_q;
  logic [NUM_NODES-1:0] req_q;
  logic [NUM_NODES-1:0] drop_q;
  logic [NUM_NODES-1:0] want_q;
  logic [NUM_NODES-1:0] guard_q;
  epoch_t [NUM_NODES-1:0] epoch_q;
  epoch_t [NUM_NODES-1:0] req_epoch_q;
  epoch_t next_epoch;
  logic [TIMER_W:0] holdoff_q;
  logic holdoff_done_q;
  logic holdoff_end;
  stamp_t [NUM_NODES-1:0] ack_time_q;
  stamp_t now_q;
  node_t sweep_q;
  timer_t resync_q;
  logic resync_tick;

  logic pick_valid;
  node_t pick_node;
  logic vs_live;
  timer_t vs_window;
  logic vs_in_guard;
  logic vs_start;
  logic vs_repeat;
  logic vs_unsync;
  logic sweep_expired;
  logic fsm_done;
  logic clear_epoch;
  logic pick_restart;

  assign en = {NUM_NODES{enable_i}} & peer_mask_i;

  // VOQ_STATE classification
  assign vs_live = vs_valid_i && en_q[vs_node_i] && holdoff_done_q;
  assign vs_window = guard_window(guard_time_i, vs_guard_i);
  // The window bit, not the stamp alone, says the answer is recent. The sweep clears it
  // once the age reaches our guard time, which is never less than the window.
  assign vs_in_guard = guard_q[vs_node_i] && ((now_q - ack_time_q[vs_node_i]) < stamp_t'(vs_window));
  // A repeat carries the epoch the source had before our answer, and the answer never has
  // that epoch. A RESTART with our current epoch comes from a source that had adopted it.
  assign vs_repeat = vs_live && vs_restart_i && !busy_q[vs_node_i] && sync_q[vs_node_i] &&
      vs_in_guard && (vs_epoch_i != epoch_q[vs_node_i]);
  assign vs_start = vs_live && vs_restart_i && !busy_q[vs_node_i] && !vs_repeat;
  assign vs_update_o = vs_live && !vs_restart_i && sync_q[vs_node_i] &&
      (vs_epoch_i == epoch_q[vs_node_i]);
  assign vs_unsync = vs_live && !vs_restart_i && !sync_q[vs_node_i] && !busy_q[vs_node_i];
  assign stale_vs_o = vs_live && !vs_restart_i && sync_q[vs_node_i] && !vs_update_o;
  assign restart_repeat_o = vs_repeat;

  // Queue of restarts waiting for the sequencer
  lfa_egrant_rr #(
      .WIDTH(NUM_NODES)
  ) u_req_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_q | drop_q),
      .advance_i(state_q == RS_IDLE),
      .valid_o  (pick_valid),
      .idx_o    (pick_node)
  );

  // A RESTART that arrives as the pick takes its node's queued flush rides on that pick, so
  // the run is a full restart. Otherwise the pick clears the new request and leaves the node
  // busy with no restart queued.
  assign pick_restart = en[pick_node] && (req_q[pick_node] || (vs_start && vs_node_i == pick_node));

  // Restart sequencer
  assign flush_valid_o = (state_q == RS_FLUSH);
  assign flush_src_o = cur_q;
  assign clear_valid_o = (state_q == RS_DRAIN) && (count_q == '0);
  assign clear_epoch = clear_valid_o && !cur_drop_q;
  // The new epoch never equals the one the source reported, so its old cells stay stale
  assign next_epoch = (epoch_q[cur_q] + 2'd1 == req_epoch_q[cur_q]) ? epoch_q[cur_q] + 2'd2 :
      epoch_q[cur_q] + 2'd1;
  assign clear_node_o = cur_q;
  assign inject_valid_o = (state_q == RS_ALLOC) && en_q[cur_q] && (placed_q < standing_i);
  assign inject_node_o = cur_q;
  assign fsm_done = (state_q == RS_DONE);
  assign restart_done_o = fsm_done && en_q[cur_q] && !cur_drop_q;

  // The sequencer is clocked only while a restart is picked or in progress
  logic fsm_clk;

  lfa_clk_gate u_fsm_gate (
      .clk_i    (clk_i),
      .en_i     ((state_q != RS_IDLE) || pick_valid || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (fsm_clk)
  );

  always_ff @(posedge fsm_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RS_IDLE;
      cur_q      <= '0;
      cur_drop_q <= 1'b0;
      count_q    <= '0;
      placed_q   <= '0;
    end else begin
      unique case (state_q)
        RS_IDLE: begin
          if (pick_valid) begin
            cur_q      <= pick_node;
            cur_drop_q <= !pick_restart;
            state_q    <= RS_START;
          end
        end
        // One idle cycle lets a grant picked before the restart reach rob ahead of the flush
        RS_START: state_q <= RS_FLUSH;
        RS_FLUSH: state_q <= RS_WAIT;
        RS_WAIT: begin
          if (flush_done_i) begin
            count_q <= drain_time_i;
            state_q <= RS_DRAIN;
          end
        end
        RS_DRAIN: begin
          if (count_q == '0) begin
            placed_q <= '0;
            state_q  <= cur_drop_q ? RS_DONE : RS_ALLOC;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        RS_ALLOC: begin
          if (inject_take_i) begin
            placed_q <= placed_q + 1'b1;
          end else if (!inject_valid_o || inject_hold_i) begin
            count_q <= timer_t'(1);
            state_q <= RS_SETTLE;
          end
        end
        // Wait for the last standing chunk to commit before the answer reads the edge
        RS_SETTLE: begin
          if (count_q == '0) begin
            state_q <= RS_DONE;
          end else begin
            count_q <= count_q - 1'b1;
          end
        end
        RS_DONE:  state_q <= RS_IDLE;
        default:  state_q <= RS_IDLE;
      endcase
    end
  end

  // Hold-off after our own reset
  assign holdoff_end = !holdoff_done_q && (holdoff_q >= {guard_time_i, 1'b0});

  // The timers below are clocked only while they count
  logic holdoff_clk;
  logic resync_clk;
  logic guard_clk;

  lfa_clk_gate u_holdoff_gate (
      .clk_i    (clk_i),
      .en_i     (!holdoff_done_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (holdoff_clk)
  );

  always_ff @(posedge holdoff_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q      <= '0;
      holdoff_done_q <= 1'b0;
    end else if (!holdoff_done_q) begin
      holdoff_q <= holdoff_q + 1'b1;
      if (holdoff_end) begin
        holdoff_done_q <= 1'b1;
      end
    end
  end

  // Resync timer for RESTART requests to unsynchronised peers
  assign resync_tick = (resync_q >= resync_period_i);

  lfa_clk_gate u_resync_gate (
      .clk_i    (clk_i),
      .en_i     ((|want_q) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (resync_clk)
  );

  always_ff @(posedge resync_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q <= '0;
    end else if (|want_q) begin
      resync_q <= resync_tick ? timer_t'(1) : resync_q + 1'b1;
    end
  end

  // Guard clock and expiry sweep
  assign sweep_expired = guard_q[sweep_q] &&
      ((now_q - ack_time_q[sweep_q]) >= stamp_t'(guard_time_i));

  lfa_clk_gate u_guard_gate (
      .clk_i    (clk_i),
      .en_i     ((|guard_q) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (guard_clk)
  );

  always_ff @(posedge guard_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q   <= '0;
      sweep_q <= '0;
    end else if (|guard_q) begin
      now_q   <= now_q + 1'b1;
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // Peer state. The epochs have their own gate; every other flag moves only on
  // one of the events in peer_en, or while a pulse of ack_set or restart_set ends.
  logic [NUM_NODES-1:0] en_d;
  logic [NUM_NODES-1:0] sync_d;
  logic [NUM_NODES-1:0] busy_d;
  logic [NUM_NODES-1:0] req_d;
  logic [NUM_NODES-1:0] drop_d;
  logic [NUM_NODES-1:0] want_d;
  logic [NUM_NODES-1:0] guard_d;
  epoch_t [NUM_NODES-1:0] epoch_d;
  epoch_t [NUM_NODES-1:0] req_epoch_d;
  logic [NUM_NODES-1:0] ack_set_d;
  logic [NUM_NODES-1:0] restart_set_d;
  logic peer_en;
  logic peer_clk;
  logic epoch_en;
  logic epoch_clk;

  always_comb begin
    sync_d        = sync_q;
    busy_d        = busy_q;
    req_d         = req_q;
    drop_d        = drop_q;
    want_d        = want_q;
    guard_d       = guard_q;
    epoch_d       = epoch_q;
    req_epoch_d   = req_epoch_q;
    en_d          = en;
    ack_set_d     = '0;
    restart_set_d = '0;

    if ((resync_tick && holdoff_done_q) || holdoff_end) begin
      restart_set_d = want_q & en_q & ~busy_q;
    end

    if (sweep_expired) begin
      guard_d[sweep_q] = 1'b0;
    end

    if (vs_unsync) begin
      restart_set_d[vs_node_i] = 1'b1;
    end

    if (vs_repeat) begin
      ack_set_d[vs_node_i] = 1'b1;
    end

    if (vs_start) begin
      req_epoch_d[vs_node_i] = vs_epoch_i;
      req_d[vs_node_i] = 1'b1;
      busy_d[vs_node_i] = 1'b1;
      sync_d[vs_node_i] = 1'b0;
      want_d[vs_node_i] = 1'b0;
    end

    if (state_q == RS_IDLE && pick_valid) begin
      req_d[pick_node]  = 1'b0;
      drop_d[pick_node] = 1'b0;
    end

    if (clear_epoch) begin
      epoch_d[cur_q] = next_epoch;
    end

    if (fsm_done && !cur_drop_q) begin
      busy_d[cur_q] = 1'b0;
      if (en_q[cur_q]) begin
        sync_d[cur_q]    = 1'b1;
        guard_d[cur_q]   = 1'b1;
        ack_set_d[cur_q] = 1'b1;
      end
    end

    // Enable edges. A disabled peer keeps only a restart already in the sequencer.
    for (int n = 0; n < NUM_NODES; n++) begin
      if (en[n] && !en_q[n]) begin
        sync_d[n]        = 1'b0;
        want_d[n]        = 1'b1;
        restart_set_d[n] = holdoff_done_q;
      end
      if (!en[n] && en_q[n]) begin
        drop_d[n] = 1'b1;
      end
      if (!en[n]) begin
        sync_d[n]        = 1'b0;
        want_d[n]        = 1'b0;
        req_d[n]         = 1'b0;
        guard_d[n]       = 1'b0;
        restart_set_d[n] = 1'b0;
        ack_set_d[n]     = 1'b0;
        if (!(state_q != RS_IDLE && !cur_drop_q && cur_q == node_t'(n))) begin
          busy_d[n] = 1'b0;
        end
      end
    end
  end

  assign peer_en = (en != en_q) || ((resync_tick && holdoff_done_q) && (|want_q)) ||
      holdoff_end || sweep_expired || vs_unsync || vs_repeat || vs_start ||
      ((state_q == RS_IDLE) && pick_valid) || fsm_done || (|ack_set_o) || (|restart_set_o) ||
      !rst_ni;
  assign epoch_en = vs_start || clear_epoch || !rst_ni;

  lfa_clk_gate u_peer_gate (
      .clk_i    (clk_i),
      .en_i     (peer_en),
      .test_en_i(1'b0),
      .gclk_o   (peer_clk)
  );

  lfa_clk_gate u_epoch_gate (
      .clk_i    (clk_i),
      .en_i     (epoch_en),
      .test_en_i(1'b0),
      .gclk_o   (epoch_clk)
  );

  always_ff @(posedge peer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q          <= '0;
      sync_q        <= '0;
      busy_q        <= '0;
      req_q         <= '0;
      drop_q        <= '0;
      want_q        <= '0;
      guard_q       <= '0;
      ack_set_o     <= '0;
      restart_set_o <= '0;
    end else begin
      en_q          <= en_d;
      sync_q        <= sync_d;
      busy_q        <= busy_d;
      req_q         <= req_d;
      drop_q        <= drop_d;
      want_q        <= want_d;
      guard_q       <= guard_d;
      ack_set_o     <= ack_set_d;
      restart_set_o <= restart_set_d;
    end
  end

  always_ff @(posedge epoch_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      req_epoch_q <= '0;
    end else begin
      epoch_q     <= epoch_d;
      req_epoch_q <= req_epoch_d;
    end
  end

  // Answer times, clocked only when an answer goes out
  stamp_t [NUM_NODES-1:0] ack_time_d;
  logic ack_time_en;
  logic ack_time_clk;

  always_comb begin
    ack_time_d = ack_time_q;
    if (vs_repeat) begin
      ack_time_d[vs_node_i] = now_q;
    end
    if (fsm_done && !cur_drop_q && en_q[cur_q]) begin
      ack_time_d[cur_q] = now_q;
    end
  end

  assign ack_time_en = vs_repeat || (fsm_done && !cur_drop_q && en_q[cur_q]) || !rst_ni;

  lfa_clk_gate u_ack_time_gate (
      .clk_i    (clk_i),
      .en_i     (ack_time_en),
      .test_en_i(1'b0),
      .gclk_o   (ack_time_clk)
  );

  always_ff @(posedge ack_time_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_time_q <= '0;
    end else begin
      ack_time_q <= ack_time_d;
    end
  end

  assign node_en_o = en_q;
  assign node_live_o = en_q & sync_q & ~busy_q;
  assign node_wait_o = en_q & ~sync_q;
  assign peer_epoch_o = epoch_q;
  assign peer_sync_o = sync_q;

`ifndef SYNTHESIS
  // A busy node has its restart queued or running, or no later RESTART can reach it
  logic busy_owned;

  always_comb begin
    busy_owned = 1'b1;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (busy_q[n] && !req_q[n] &&
          !(state_q != RS_IDLE && !cur_drop_q && cur_q == node_t'(n))) begin
        busy_owned = 1'b0;
      end
    end
  end
`endif

  `LFA_ASSERT(
      a_peer_gate,
      !peer_en |-> (en_d == en_q) && (sync_d == sync_q) && (busy_d == busy_q) && (req_d == req_q) && (drop_d == drop_q) && (want_d == want_q) && (guard_d == guard_q) && (ack_set_d == ack_set_o) && (restart_set_d == restart_set_o),
      clk_i, rst_ni)
  `LFA_ASSERT(a_epoch_gate, !epoch_en |-> (epoch_d == epoch_q) && (req_epoch_d == req_epoch_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_ack_time_gate, !ack_time_en |-> ack_time_d == ack_time_q, clk_i, rst_ni)
  `LFA_ASSERT(a_rs_holdoff_quiet,
              !holdoff_done_q |-> (ack_set_o == '0) && (restart_set_o == '0) && !vs_start, clk_i,
              rst_ni)
  `LFA_ASSERT(a_rs_guard_age,
              guard_q[sweep_q] |-> {1'b0, stamp_t'(now_q - ack_time_q[sweep_q])} < AGE_LIMIT,
              clk_i, rst_ni)
  `LFA_ASSERT(a_rs_sync_not_busy, (sync_q & busy_q) == '0, clk_i, rst_ni)
  `LFA_ASSERT(a_rs_req_busy, (req_q & ~busy_q) == '0, clk_i, rst_ni)
  `LFA_ASSERT(a_rs_busy_owned, busy_owned, clk_i, rst_ni)
  `LFA_ASSERT(a_rs_cur_busy, (state_q != RS_IDLE && !cur_drop_q) |-> busy_q[cur_q], clk_i, rst_ni)
  `LFA_ASSERT(a_rs_inject_placed, inject_valid_o |-> placed_q < standing_i, clk_i, rst_ni)
  `LFA_ASSERT(a_rs_done_flush, flush_done_i |-> state_q == RS_WAIT, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_rs_flush_known, flush_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(a_rs_drain_quiet,
              (vs_live && busy_q[vs_node_i]) |-> !vs_unsync && !vs_start && !vs_repeat, clk_i,
              rst_ni)
  `LFA_COVER(c_rs_repeat, vs_repeat, clk_i, rst_ni)
  `LFA_COVER(c_rs_peer_window, vs_repeat && (vs_guard_i < guard_time_i), clk_i, rst_ni)
  `LFA_COVER(c_rs_epoch_new, vs_start && sync_q[vs_node_i] && vs_in_guard, clk_i, rst_ni)
  `LFA_COVER(c_rs_epoch_skip, clear_epoch && (epoch_q[cur_q] + 2'd1 == req_epoch_q[cur_q]), clk_i,
             rst_ni)
  `LFA_COVER(c_rs_queue, vs_start && state_q != RS_IDLE, clk_i, rst_ni)
  `LFA_COVER(c_rs_start_at_pick,
             vs_start && state_q == RS_IDLE && pick_valid && vs_node_i == pick_node, clk_i, rst_ni)
  `LFA_COVER(c_rs_standing_held, inject_valid_o && inject_hold_i && !inject_take_i, clk_i, rst_ni)

endmodule
