// Unit testbench of lfa_egrant: sources and rob are played here, the reference model checks

module tb_lfa_egrant;
  import lfa_pkg::*;
  import lfa_egrant_ref_pkg::*;

  typedef enum int {
    SRC_IDLE,
    SRC_RESTARTING,
    SRC_SYNC
  } src_state_e;

  typedef enum int {
    PLAN_NONE,
    PLAN_REPEAT,
    PLAN_RESTART
  } src_plan_e;

  typedef struct {
    pchunk_t   pchunk;
    chunk_no_t chunk_no;
    longint    ready;
    bit        passed;
  } held_chunk_t;

  // A passed chunk waiting for its cells to leave the egress port
  typedef struct {
    ctx_t   ctx;
    longint due;
  } out_chunk_t;

  // Entries of rob's two egress queues
  localparam int ROB_OUT_DEPTH = 6;

  // Traffic knobs of one phase
  typedef struct {
    string name;
    int cycles;
    int peers;
    int class_mask;
    int demand_pct;
    int top_pct;
    int backlog;
    int late_pct;
    int return_pct;
    int plan_pct;
    int deaf_pct;
    int ready_pct;
    int vs_gap_pct;
    int free_min;
    int free_max;
    bit full_chunks;
    bit owner_mode;
    int packet_max;
    bit mid_reset;
    bit toggle_peer;
    int disabled_start;
  } phase_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  logic vs_valid;
  logic vs_ready;
  vs_msg_t vs;
  logic grant_valid;
  logic grant_ready;
  grant_msg_t grant;
  logic alloc_valid;
  chunk_alloc_t alloc;
  logic pass_valid;
  ctx_t pass_ctx;
  logic free_valid;
  chunk_free_t free;
  logic edge_valid;
  rob_edge_t rob_edge;
  logic flush_valid;
  node_t flush_src;
  logic flush_done;
  epoch_t [NUM_NODES-1:0] peer_epoch;
  logic [NUM_NODES-1:0] peer_sync;
  logic [NUM_CLASSES-1:0] owner_valid;
  node_t [NUM_CLASSES-1:0] owner_node;
  egrant_evt_t evt;

  lfa_egrant dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .vs_valid_i   (vs_valid),
      .vs_ready_o   (vs_ready),
      .vs_i         (vs),
      .grant_valid_o(grant_valid),
      .grant_ready_i(grant_ready),
      .grant_o      (grant),
      .alloc_valid_o(alloc_valid),
      .alloc_o      (alloc),
      .pass_valid_i (pass_valid),
      .pass_ctx_i   (pass_ctx),
      .free_valid_i (free_valid),
      .free_i       (free),
      .edge_valid_o (edge_valid),
      .edge_o       (rob_edge),
      .flush_valid_o(flush_valid),
      .flush_src_o  (flush_src),
      .flush_done_i (flush_done),
      .peer_epoch_o (peer_epoch),
      .peer_sync_o  (peer_sync),
      .owner_valid_i(owner_valid),
      .owner_node_i (owner_node),
      .evt_o        (evt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  egrant_ref model;
  phase_t ph;
  longint cycle;
  bit traffic_on;
  bit trace;
  bit vs_hold;
  bit in_reset;
  longint reset_cycle;

  // Sources
  src_state_e src_state[NUM_NODES];
  epoch_t src_epoch[NUM_NODES];
  // Epoch at the start of the restart, carried by every repeat of it
  epoch_t src_restart_epoch[NUM_NODES];
  // GUARD_TIME of the source adapter, sent in its RESTART, or 0 for our own
  timer_t src_guard[NUM_NODES];
  int src_deaf[NUM_NODES];
  // The answer named a destination without standing credit, so class 3 returns credit
  bit src_return3[NUM_NODES];
  longint src_restart_cycle[NUM_NODES];
  longint src_ack_cycle[NUM_NODES];
  src_plan_e src_plan[NUM_NODES];
  longint src_plan_cycle[NUM_NODES];
  int src_repeats_left[NUM_NODES];
  chunk_no_t src_gedge[NUM_CTX];
  seq_t src_demand[NUM_CTX];
  seq_t src_sent[NUM_CTX];
  seq_t src_reported[NUM_CTX];
  vs_msg_t src_old[NUM_CTX];
  bit src_old_valid[NUM_CTX];
  longint src_old_cycle[NUM_CTX];
  vs_msg_t vs_queue[$];
  int active_nodes[$];

  // Rob
  held_chunk_t rob_chunks[NUM_CTX][$];
  bit rob_flushing;
  node_t rob_flush_node;
  int rob_flush_wait;
  longint flush_done_cycle;
  // A VOQ_STATE RESTART met the pick of its own node's queued flush
  int restart_at_pick_hits;
  out_chunk_t rob_out[$];
  bit rob_stall;
  logic [NUM_CLASSES-1:0] rob_owner_valid;
  node_t rob_owner_node[NUM_CLASSES];
  int rob_owner_left[3];
  longint rob_owner_since[3];
  int packets_done[3];

  // Edges to rob, expected
  seq_t edge_stored[NUM_CTX];
  bit edge_known[NUM_CTX];
  rob_edge_t edge_expect[$];

  // GRANTs and rob edges seen per context, for the repeated VOQ_STATE case
  int grants_seen[NUM_CTX];
  chunk_no_t grant_last_edge[NUM_CTX];
  int edges_seen[NUM_CTX];
  rob_edge_t edge_last[NUM_CTX];

  // Directed cases drive the sources and the frees by hand
  bit manual;
  int grant_loss_pct;
  int lost_grants;
  ctx_t free_plan[$];

  // Event counters
  int cnt_done;
  int cnt_repeat;
  int cnt_stale;
  int total_errors;
  int total_allocs;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  function automatic cfg_t base_cfg();
    cfg_t c;
    c = '0;
    c.resync_period = timer_t'(600);
    c.drain_time = timer_t'(60);
    c.guard_time = timer_t'(2000);
    c.pacer_rate = RATE_W'(2048);
    c.source_cap = '0;
    c.standing_credit = 3'd1;
    c.owner_reserve = PCHUNK_CNT_W'(ROB_CHUNKS / 16);
    for (int k = 0; k < NUM_CLASSES; k++) c.class_pool[k] = PCHUNK_CNT_W'(ROB_CHUNKS / 8);
    return c;
  endfunction

  function automatic void pick_peers(int count);
    active_nodes.delete();
    cfg.peer_mask = '0;
    while (active_nodes.size() < count) begin
      int n = rand_range(0, NUM_NODES - 1);
      if (!cfg.peer_mask[n]) begin
        cfg.peer_mask[n] = 1'b1;
        active_nodes.push_back(n);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Source behaviour
  // ---------------------------------------------------------------------------

  function automatic void source_reset_all();
    for (int n = 0; n < NUM_NODES; n++) begin
      src_state[n] = SRC_IDLE;
      src_epoch[n] = '0;
      src_restart_epoch[n] = '0;
      src_deaf[n] = 0;
      src_return3[n] = 0;
      src_plan[n] = PLAN_NONE;
      src_repeats_left[n] = 0;
      src_restart_cycle[n] = 0;
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      src_gedge[i] = '0;
      src_demand[i] = '0;
      src_sent[i] = '0;
      src_reported[i] = '0;
    end
    vs_queue.delete();
  endfunction

  function automatic void send_vs(ctx_t ctx, bit restart);
    vs_msg_t m;
    m.peer = voq_node(ctx);
    m.cls = voq_class(ctx);
    m.epoch = src_epoch[voq_node(ctx)];
    m.sent = src_sent[ctx];
    m.demand = src_demand[ctx];
    m.skip = src_sent[ctx];
    m.restart = restart;
    if (restart) begin
      m.epoch  = src_restart_epoch[voq_node(ctx)];
      m.sent   = '0;
      m.demand = seq_t'(guard_of(voq_node(ctx)));
      m.skip   = seq_t'(guard_of(voq_node(ctx)) >> $bits(seq_t));
    end
    // RESTART goes ahead of queued reports so that its timing against the guard holds
    if (restart && !vs_hold) vs_queue.push_front(m);
    else vs_queue.push_back(m);
    if (!restart) begin
      src_reported[ctx] = src_demand[ctx];
      if (chance(50)) begin
        src_old[ctx] = m;
        src_old_valid[ctx] = 1;
        src_old_cycle[ctx] = cycle;
      end
    end
  endfunction

  // A late copy lives no longer than the drain time, as in the fabric
  function automatic bit late_ok(ctx_t ctx);
    return src_old_valid[ctx] && cycle - src_old_cycle[ctx] < longint'(cfg.drain_time);
  endfunction

  function automatic timer_t guard_of(int n);
    return (src_guard[n] != '0) ? src_guard[n] : cfg.guard_time;
  endfunction

  // Repeat window of the destination for this source
  function automatic longint window_of(int n);
    return longint'(guard_window(cfg.guard_time, guard_of(n)));
  endfunction

  function automatic void source_restart(int n);
    src_state[n] = SRC_RESTARTING;
    src_restart_epoch[n] = src_epoch[n];
    src_restart_cycle[n] = cycle;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ctx_t ctx = voq_of(node_t'(n), class_t'(c));
      src_gedge[ctx] = '0;
      src_demand[ctx] = '0;
      src_sent[ctx] = '0;
      src_reported[ctx] = '0;
    end
    send_vs(voq_of(node_t'(n), class_t'(3)), 1'b1);
  endfunction

  function automatic void source_grant(grant_msg_t g);
    int   n = int'(g.peer);
    ctx_t ctx = voq_of(g.peer, g.cls);
    if (g.restart) begin
      if (src_state[n] == SRC_RESTARTING) return;
      if (src_state[n] == SRC_SYNC && cycle - src_ack_cycle[n] < longint'(cfg.guard_time)) return;
      if (src_deaf[n] > 0) begin
        src_deaf[n]--;
        return;
      end
      source_restart(n);
    end else if (g.restart_ack) begin
      if (src_state[n] == SRC_RESTARTING) begin
        src_state[n] = SRC_SYNC;
        src_ack_cycle[n] = cycle;
        src_epoch[n] = g.epoch;
        src_return3[n] = g.sent_edge == '0;
        src_gedge[ctx] = g.grant_edge;
        src_repeats_left[n] = 0;
        if (traffic_on && chance(ph.plan_pct)) begin
          if (chance(50)) begin
            // Two repeats, the second past the guard of the first answer but inside the
            // guard of the repeated one
            src_plan[n] = PLAN_REPEAT;
            src_plan_cycle[n] = cycle + window_of(n) / 2;
            src_repeats_left[n] = chance(50) ? 2 : 1;
          end else begin
            src_plan[n] = PLAN_RESTART;
            src_plan_cycle[n] = cycle + window_of(n) + 300;
          end
        end
      end
    end else if (grant_loss_pct > 0 && chance(grant_loss_pct)) begin
      // Lost in the fabric
      lost_grants++;
    end else if (src_state[n] == SRC_SYNC && g.epoch == src_epoch[n] && chunk_lt(
            src_gedge[ctx], g.grant_edge
        )) begin
      src_gedge[ctx] = g.grant_edge;
    end
  endfunction

  // One cycle of source activity
  function automatic void source_step();
    int   n;
    ctx_t ctx;
    int   cls;
    if (active_nodes.size() == 0) return;

    // Planned repeats and restarts
    foreach (active_nodes[k]) begin
      int p = active_nodes[k];
      if (src_plan[p] != PLAN_NONE && cycle >= src_plan_cycle[p] && src_state[p] == SRC_SYNC) begin
        if (src_plan[p] == PLAN_REPEAT) begin
          send_vs(voq_of(node_t'(p), class_t'(3)), 1'b1);
          src_repeats_left[p]--;
        end else begin
          source_restart(p);
        end
        src_plan[p] = PLAN_NONE;
        if (src_repeats_left[p] > 0) begin
          src_plan[p] = PLAN_REPEAT;
          src_plan_cycle[p] = cycle + 3 * window_of(p) / 4;
        end
      end
      if (src_state[p] == SRC_RESTARTING && cycle - src_restart_cycle[p] > 8000) begin
        source_restart(p);
      end
    end

    n = active_nodes[rand_range(0, active_nodes.size()-1)];
    do cls = rand_range(0, 3); while (!ph.class_mask[cls]);
    ctx = voq_of(node_t'(n), class_t'(cls));

    if (src_state[n] != SRC_SYNC) begin
      // An unsynchronised source may still have an old VOQ_STATE in flight
      if (chance(ph.late_pct) && late_ok(ctx)) begin
        vs_queue.push_back(src_old[ctx]);
        src_old_valid[ctx] = 0;
      end
      return;
    end

    // New cells
    if (chance(
            ph.demand_pct
        ) && (cls != 3 || chance(
            ph.top_pct
        )) && int'(seq_t'(src_demand[ctx] - src_sent[ctx])) < ph.backlog) begin
      src_demand[ctx] = src_demand[ctx] + seq_t'(rand_range(1, 12));
    end

    // Cells leave against credit
    if (chance(60)) begin
      seq_t limit = {src_gedge[ctx], 2'b00};
      if (seq_lt(src_sent[ctx], limit) && seq_lt(src_sent[ctx], src_demand[ctx])) begin
        int room = int'(seq_t'(limit - src_sent[ctx]));
        int queued = int'(seq_t'(src_demand[ctx] - src_sent[ctx]));
        int step = rand_range(1, 8);
        if (step > room) step = room;
        if (step > queued) step = queued;
        src_sent[ctx] = src_sent[ctx] + seq_t'(step);
      end
    end

    // Credit return from an empty queue holding part of a chunk
    if ((cls != 3 || src_return3[n]) && src_sent[ctx] == src_demand[ctx] && src_sent[ctx][1:0] != 2'b00 && seq_lt(
            src_sent[ctx], {src_gedge[ctx], 2'b00}
        ) && chance(
            ph.return_pct
        )) begin
      vs_msg_t m;
      seq_t boundary = {src_sent[ctx][15:2] + 1'b1, 2'b00};
      m.peer = node_t'(n);
      m.cls = class_t'(cls);
      m.epoch = src_epoch[n];
      m.skip = src_sent[ctx];
      m.sent = boundary;
      m.demand = boundary;
      m.restart = 1'b0;
      src_sent[ctx] = boundary;
      src_demand[ctx] = boundary;
      src_reported[ctx] = boundary;
      vs_queue.push_back(m);
      return;
    end

    // Threshold crossings, resync, late and duplicated reports
    if (vs_queue.size() > 4) return;
    if (int'(seq_t'(src_demand[ctx] - src_reported[ctx])) >= 4 || (seq_lt(
            src_sent[ctx], src_demand[ctx]
        ) && !seq_lt(
            src_sent[ctx], {src_gedge[ctx] - 1'b1, 2'b00}
        )) || chance(
            3
        )) begin
      send_vs(ctx, 1'b0);
    end else if (chance(ph.late_pct) && chance(20)) begin
      // A report of the previous epoch, as if held in the fabric past the drain time
      vs_msg_t m;
      m.peer = node_t'(n);
      m.cls = class_t'(cls);
      m.epoch = src_epoch[n] - 1'b1;
      m.sent = seq_t'($urandom);
      m.demand = m.sent + seq_t'(rand_range(0, 400));
      m.skip = m.sent;
      m.restart = 1'b0;
      vs_queue.push_back(m);
    end else if (chance(ph.late_pct) && late_ok(ctx)) begin
      vs_queue.push_back(src_old[ctx]);
      src_old_valid[ctx] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Rob behaviour
  // ---------------------------------------------------------------------------

  function automatic void rob_reset();
    for (int i = 0; i < NUM_CTX; i++) rob_chunks[i].delete();
    rob_out.delete();
    rob_stall      = 0;
    rob_flushing   = 0;
    rob_flush_wait = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rob_owner_valid[c] = 1'b0;
      rob_owner_node[c]  = '0;
    end
    for (int c = 0; c < 3; c++) begin
      rob_owner_left[c]  = 0;
      rob_owner_since[c] = cycle;
    end
  endfunction

  // Passed chunks sit at the front of a context's list until their free
  function automatic int rob_passed(ctx_t ctx);
    int k = 0;
    while (k < rob_chunks[ctx].size() && rob_chunks[ctx][k].passed) k++;
    return k;
  endfunction

  function automatic int rob_unpassed(ctx_t ctx);
    return rob_chunks[ctx].size() - rob_passed(ctx);
  endfunction

  function automatic void rob_drive_free(ctx_t ctx);
    held_chunk_t h = rob_chunks[ctx].pop_front();
    free_valid = 1'b1;
    free.ctx = ctx;
    free.pchunk = h.pchunk;
    if (ph.full_chunks || chance(60)) free.used_bytes = 11'(CHUNK_BYTES);
    else free.used_bytes = 11'(rand_range(0, CHUNK_BYTES));
  endfunction

  // E passes the oldest held chunk, whose cells then wait in the egress queues
  function automatic void rob_take_pass(ctx_t ctx);
    out_chunk_t o;
    int k = rob_passed(ctx);
    rob_chunks[ctx][k].passed = 1;
    pass_valid = 1'b1;
    pass_ctx = ctx;
    o.ctx = ctx;
    o.due = cycle + longint'(rand_range(0, 6));
    rob_out.push_back(o);
  endfunction

  function automatic bit rob_out_room();
    return rob_out.size() < ROB_OUT_DEPTH;
  endfunction

  // A context opens an egress packet only with its first cell in a held chunk
  function automatic void rob_new_owner(int c);
    int pick[$];
    foreach (active_nodes[k]) begin
      if (rob_unpassed(voq_of(node_t'(active_nodes[k]), class_t'(c))) > 0) begin
        pick.push_back(active_nodes[k]);
      end
    end
    if (pick.size() == 0) begin
      rob_owner_valid[c] = 1'b0;
      return;
    end
    rob_owner_valid[c] = 1'b1;
    rob_owner_node[c]  = node_t'(pick[rand_range(0, pick.size()-1)]);
    rob_owner_left[c]  = rand_range(2, ph.packet_max);
    rob_owner_since[c] = cycle;
  endfunction

  // Drive the free port and flush_done for the next cycle
  function automatic void rob_step();
    free_valid = 1'b0;
    free = '0;
    pass_valid = 1'b0;
    pass_ctx = '0;
    flush_done = 1'b0;

    // The egress port reads out passed chunks in order
    if (rob_out.size() > 0 && !rob_stall && rob_out[0].due <= cycle) begin
      out_chunk_t o = rob_out.pop_front();
      if (rob_passed(o.ctx) == 0)
        model.error($sformatf("rob model: ctx %0d freed unpassed", o.ctx));
      rob_drive_free(o.ctx);
    end

    // A flush waits for the egress queues, then passes and frees every chunk of the source,
    // one a cycle, then reports done
    if (rob_flushing) begin
      if (rob_flush_wait > 0 || rob_out.size() > 0 || free_valid) begin
        if (rob_flush_wait > 0) rob_flush_wait--;
        return;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ctx_t ctx = voq_of(rob_flush_node, class_t'(c));
        if (rob_chunks[ctx].size() > 0) begin
          pass_valid = 1'b1;
          pass_ctx   = ctx;
          rob_drive_free(ctx);
          return;
        end
      end
      flush_done   = 1'b1;
      rob_flushing = 0;
      return;
    end

    // Directed cases pass only what they plan
    if (manual) begin
      if (free_plan.size() > 0 && rob_out_room()) begin
        ctx_t ctx = free_plan.pop_front();
        if (rob_unpassed(ctx) > 0) rob_take_pass(ctx);
      end
      return;
    end

    // Owners hand over when their packet has drained
    if (ph.owner_mode) begin
      for (int c = 0; c < 3; c++) begin
        if (!rob_owner_valid[c] || rob_owner_left[c] <= 0) begin
          if (rob_owner_valid[c]) packets_done[c]++;
          rob_new_owner(c);
        end
      end
    end else if (chance(1)) begin
      int c = rand_range(0, 2);
      if (chance(30)) rob_owner_valid[c] = 1'b0;
      else rob_new_owner(c);
    end

    // Passes: class 3 and, outside owner mode, every class drain when due
    for (int tries = 0; tries < 4 && rob_out_room(); tries++) begin
      ctx_t ctx;
      int   c;
      int   k;
      if (ph.owner_mode && chance(70)) begin
        c = rand_range(0, 2);
        if (!rob_owner_valid[c]) continue;
        ctx = voq_of(rob_owner_node[c], class_t'(c));
      end else begin
        ctx = voq_of(node_t'(active_nodes[rand_range(0, active_nodes.size()-1)]),
                     class_t'(rand_range(0, 3)));
        c = int'(voq_class(ctx));
        if (ph.owner_mode && c != 3) continue;
      end
      // A chunk drains once the source has sent or returned all four of its cells
      k = rob_passed(ctx);
      if (k < rob_chunks[ctx].size() && rob_chunks[ctx][k].ready <= cycle && !seq_lt(
              src_sent[ctx], {rob_chunks[ctx][k].chunk_no + 1'b1, 2'b00}
          )) begin
        rob_take_pass(ctx);
        if (ph.owner_mode && c != 3) rob_owner_left[c]--;
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle monitor and drivers, at the falling edge
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!in_reset) begin
      owner_snap_t owners;
      cycle++;
      model.cycle = cycle;

      // Pulses of this cycle
      if (trace) begin
        if (flush_valid) $display("%0d FLUSH %0d", cycle, flush_src);
        if (alloc_valid) begin
          $display("%0d ALLOC ctx %0d chunk %0d p%0d", cycle, alloc.ctx, alloc.chunk_no,
                   alloc.pchunk);
        end
      end
      if (dut.u_restart.vs_start && dut.u_restart.pick_valid &&
          dut.u_restart.state_q == dut.u_restart.RS_IDLE &&
          dut.u_restart.vs_node_i == dut.u_restart.pick_node) begin
        restart_at_pick_hits++;
      end
      if (flush_valid) begin
        model.on_flush(flush_src);
        for (int c = 0; c < NUM_CLASSES; c++) edge_known[voq_of(flush_src, class_t'(c))] = 0;
        if (rob_flushing) model.error("flush while a flush is running");
        rob_flushing   = 1;
        rob_flush_node = flush_src;
        rob_flush_wait = rand_range(1, 6);
      end
      if (alloc_valid) begin
        held_chunk_t h;
        model.on_alloc(alloc);
        total_allocs++;
        h.pchunk = alloc.pchunk;
        h.chunk_no = alloc.chunk_no;
        h.ready = cycle + longint'(rand_range(ph.free_min, ph.free_max));
        h.passed = 0;
        rob_chunks[alloc.ctx].push_back(h);
      end
      if (edge_valid) begin
        if (edge_expect.size() == 0) begin
          model.error("edge to rob without a VOQ_STATE");
        end else begin
          rob_edge_t e;
          edges_seen[rob_edge.ctx]++;
          edge_last[rob_edge.ctx] = rob_edge;
          e = edge_expect.pop_front();
          if (e != rob_edge) begin
            model.error($sformatf(
                        "edge ctx %0d sent %0d skip %0d, expected ctx %0d %0d %0d",
                        rob_edge.ctx,
                        rob_edge.sent,
                        rob_edge.skip,
                        e.ctx,
                        e.sent,
                        e.skip
                        ));
          end
        end
      end
      cnt_done += int'(evt.restart_done);
      cnt_repeat += int'(evt.restart_repeat);
      cnt_stale += int'(evt.stale_vs);

      // Owner-mode progress: a packet never waits for ever. Sources are silent while a phase
      // drains, so an owner whose cells are still unsent cannot finish then.
      if (ph.owner_mode && traffic_on) begin
        for (int c = 0; c < 3; c++) begin
          if (rob_owner_valid[c] && cycle - rob_owner_since[c] > 6000) begin
            model.error($sformatf("class %0d owner %0d stalled", c, rob_owner_node[c]));
            rob_owner_since[c] = cycle;
          end
        end
      end

      // Inputs for the next rising edge
      if (traffic_on) source_step();
      if (!vs_hold) begin
        vs_valid = 1'b0;
        if (vs_queue.size() > 0 && !chance(ph.vs_gap_pct)) begin
          vs_valid = 1'b1;
          vs = vs_queue[0];
        end
      end
      // ltx takes no GRANT for a peer that the registers of this cycle disable
      grant_ready = chance(ph.ready_pct) &&
          !(grant_valid && !(cfg.enable && cfg.peer_mask[grant.peer]));
      rob_step();
      if (flush_done) flush_done_cycle = cycle;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        owner_valid[c] = rob_owner_valid[c];
        owner_node[c]  = rob_owner_node[c];
      end

      // Transfers at that edge
      if (trace) begin
        if (vs_valid && vs_ready) begin
          $display("%0d VS n%0d c%0d e%0d sent %0d dem %0d skip %0d rs %0d", cycle, vs.peer,
                   vs.cls, vs.epoch, vs.sent, vs.demand, vs.skip, vs.restart);
        end
        if (flush_done) $display("%0d FLUSH_DONE", cycle);
        if (pass_valid) $display("%0d PASS ctx %0d", cycle, pass_ctx);
        if (free_valid) begin
          $display("%0d FREE ctx %0d p%0d used %0d", cycle, free.ctx, free.pchunk, free.used_bytes);
        end
        if (grant_valid && grant_ready) begin
          $display("%0d GRANT n%0d c%0d e%0d edge %0d rs %0d ack %0d", cycle, grant.peer,
                   grant.cls, grant.epoch, grant.grant_edge, grant.restart, grant.restart_ack);
        end
      end
      vs_hold = vs_valid && !vs_ready;
      if (vs_valid && vs_ready) begin
        vs_msg_t m;
        ctx_t ctx;
        m   = vs_queue.pop_front();
        ctx = voq_of(m.peer, m.cls);
        if (!m.restart && model.pstate[m.peer] == PS_SYNC && m.epoch == model.epoch[m.peer] &&
            model.enabled(
                m.peer
            )) begin
          rob_edge_t e;
          bit newer;
          newer = !edge_known[ctx] || !seq_lt(m.sent, edge_stored[ctx]);
          e.ctx = ctx;
          e.sent = newer ? m.sent : edge_stored[ctx];
          e.skip = newer ? m.skip : e.sent;
          edge_stored[ctx] = e.sent;
          edge_known[ctx] = 1;
          edge_expect.push_back(e);
        end
        model.on_vs(m);
      end
      if (pass_valid) model.on_pass(pass_ctx);
      if (free_valid) model.on_free(free);
      if (grant_valid && grant_ready) begin
        if (!grant.restart && !grant.restart_ack) begin
          grants_seen[voq_of(grant.peer, grant.cls)]++;
          grant_last_edge[voq_of(grant.peer, grant.cls)] = grant.grant_edge;
        end
        model.on_grant(grant, peer_sync[grant.peer], peer_epoch[grant.peer]);
        source_grant(grant);
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        owners.valid[c] = owner_valid[c];
        owners.node[c]  = owner_node[c];
      end
      model.tick(owners);
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  // Control steps land between the rising and falling edges, away from both samplers
  task automatic ctrl_step(int count);
    repeat (count) begin
      @(posedge clk);
      #2;
    end
  endtask

  // A destination reset alone leaves the sources in their epochs with reports in flight
  task automatic apply_reset(bit keep_sources = 0);
    in_reset = 1;
    rst_n = 1'b0;
    vs_valid = 1'b0;
    vs_hold = 0;
    free_valid = 1'b0;
    pass_valid = 1'b0;
    flush_done = 1'b0;
    grant_ready = 1'b0;
    owner_valid = '0;
    ctrl_step(3);
    if (keep_sources) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        src_plan[n] = PLAN_NONE;
        src_repeats_left[n] = 0;
      end
    end else begin
      source_reset_all();
    end
    cnt_done   = 0;
    cnt_repeat = 0;
    cnt_stale  = 0;
    rob_reset();
    edge_expect.delete();
    for (int i = 0; i < NUM_CTX; i++) edge_known[i] = 0;
    model.reset(cycle);
    model.cfg = '0;
    reset_cycle = cycle;
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  task automatic finish_phase();
    total_errors += model.errors;
    $display("%0d phase %s: %0d allocs (%0d demand, %0d standing, %0d restart), %0d answers,",
             cycle, ph.name, model.n_alloc, model.n_demand_grants, model.n_standing_grants,
             model.n_restart_allocs, model.n_answers);
    $display("    %0d acks, %0d repeats, %0d restart grants, %0d stale, checks %0d/%0d/%0d,",
             model.n_acks, model.n_repeats, model.n_restart_grants, model.n_stale,
             model.n_top_checks, model.n_owner_checks, model.n_other_checks);
    $display("    class 3 waiting at %0d grants, owners at %0d, %0d peers flushed on disable",
             model.n_top_waiting, model.n_owner_waiting, model.n_drops);
    $display("    %0d epoch skips, %0d repeats after G moved, %0d past the first guard,",
             model.n_epoch_skips, model.n_repeat_moved, model.n_guard_renewed);
    $display("    %0d reports ignored in hold-off", model.n_holdoff_ignored);
    $display("    spare checks %0d, owner next chunks %0d, class 3 owner reserve checks %0d",
             model.n_spare_checks, model.n_owner_next, model.n_top_other_checks);
    $display("    %0d restart answers short of STANDING, %0d standing chunks granted after them",
             model.n_short_acks, model.n_standing_late);
    $display("    %0d reports ignored in hold-off, %0d restarts in the source's window,",
             model.n_holdoff_ignored, model.n_peer_window);
    $display("    %0d new restarts with our epoch inside the window", model.n_epoch_new);
    $display("    packets %0d/%0d/%0d, %0d errors", packets_done[0], packets_done[1],
             packets_done[2], model.errors);
    if (model.n_alloc == 0 || model.n_acks == 0) begin
      $display("ERROR phase %s made no grants or restarts", ph.name);
      total_errors++;
    end
  endtask

  // Take a synchronised peer out of the mask, as software may
  function automatic int peer_off();
    foreach (active_nodes[k]) begin
      int n = active_nodes[k];
      if (src_state[n] == SRC_SYNC && model.pstate[n] == PS_SYNC && src_plan[n] == PLAN_NONE) begin
        cfg.peer_mask[n] = 1'b0;
        model.set_cfg(cfg);
        src_state[n] = SRC_IDLE;
        return n;
      end
    end
    return -1;
  endfunction

  task automatic run_phase(phase_t p, cfg_t c);
    longint start;
    int toggle_node = -1;
    ph = p;
    model = new();
    for (int k = 0; k < 3; k++) packets_done[k] = 0;
    apply_reset();
    cfg = c;
    model.holdoff_end = reset_cycle + 2 * longint'(cfg.guard_time);
    model.top_traffic = p.class_mask[3];
    pick_peers(p.peers);
    for (int k = 0; k < p.peers; k++) begin
      if (chance(p.deaf_pct)) src_deaf[active_nodes[k]] = rand_range(1, 2);
    end

    // Half the sources hold a shorter guard time than ours
    for (int n = 0; n < NUM_NODES; n++) begin
      src_guard[n] = chance(50) ? timer_t'(3 * int'(cfg.guard_time) / 4) : '0;
    end

    // Traffic from peers while the block is disabled is dropped
    traffic_on = 1;
    if (p.disabled_start > 0) begin
      for (int k = 0; k < p.peers; k++) begin
        src_state[active_nodes[k]] = SRC_SYNC;
      end
      cfg.enable = 1'b0;
      model.set_cfg(cfg);
      ctrl_step(p.disabled_start);
      traffic_on = 0;
      ctrl_step(20);
      source_reset_all();
      traffic_on = 1;
    end

    // Access in the first cycle after reset and enable; the phase is timed from the hold-off end
    cfg.enable = 1'b1;
    model.set_cfg(cfg);
    start = model.holdoff_end;
    while (cycle - start < longint'(p.cycles)) begin
      ctrl_step(1);
      if (p.toggle_peer && cycle - start == longint'(p.cycles) / 8) toggle_node = peer_off();
      if (p.toggle_peer && toggle_node >= 0 &&
          cycle - start == longint'(p.cycles) / 8 + longint'(cfg.guard_time) + 300) begin
        cfg.peer_mask[toggle_node] = 1'b1;
        model.set_cfg(cfg);
        toggle_node = -1;
      end
      if (p.mid_reset && cycle - start == longint'(p.cycles) / 2) begin
        $display("%0d reset under traffic", cycle);
        total_errors += model.errors;
        model.errors = 0;
        apply_reset(1'b1);
        model.holdoff_end = reset_cycle + 2 * longint'(cfg.guard_time);
        model.top_traffic = p.class_mask[3];
        model.set_cfg(cfg);
        for (int k = 0; k < p.peers; k++) begin
          if (chance(p.deaf_pct)) src_deaf[active_nodes[k]] = rand_range(1, 2);
        end
      end

      // Repeats sent before the reset arrive inside the hold-off and must start nothing
      if (cycle == reset_cycle + longint'(cfg.guard_time) / 2 ||
          cycle == reset_cycle + longint'(cfg.guard_time) * 3 / 2) begin
        foreach (active_nodes[k]) begin
          if (src_state[active_nodes[k]] == SRC_SYNC && chance(50)) begin
            send_vs(voq_of(node_t'(active_nodes[k]), class_t'(3)), 1'b1);
          end
        end
      end
    end

    // Drain: no new traffic, ltx always ready, every answer must arrive
    traffic_on   = 0;
    ph.ready_pct = 100;
    ctrl_step(int'(cfg.guard_time) + 1000);
    model.final_check(cnt_done, cnt_repeat, cnt_stale);
    finish_phase();
  endtask

  // Pacer: saturating demand, the rate is set by the bucket alone
  task automatic check_pacer_rate(longint window, longint allocs_before);
    longint granted = longint'(model.n_alloc) - allocs_before;
    longint expect_chunks = window * longint'(cfg.pacer_rate) / 16 / longint'(CHUNK_BYTES);
    $display("    pacer: %0d chunks in %0d cycles, rate allows %0d", granted, window,
             expect_chunks);
    if (granted < expect_chunks - 6 || granted > expect_chunks + 10) begin
      model.error($sformatf("pacer gave %0d chunks, expected %0d", granted, expect_chunks));
    end
  endtask


  // ---------------------------------------------------------------------------
  // Directed hazard cases
  // ---------------------------------------------------------------------------

  function automatic cfg_t directed_cfg();
    cfg_t c;
    c = base_cfg();
    c.resync_period = timer_t'(200);
    c.guard_time = timer_t'(400);
    c.drain_time = timer_t'(30);
    c.pacer_rate = RATE_W'(4095);
    return c;
  endfunction

  function automatic void set_demand(ctx_t ctx, int demand);
    src_demand[ctx] = seq_t'(demand);
    send_vs(ctx, 1'b0);
  endfunction

  task automatic wait_synced(int n, int limit);
    for (int t = 0; t < limit; t++) begin
      if (src_state[n] == SRC_SYNC && model.pstate[n] == PS_SYNC && vs_queue.size() == 0) return;
      ctrl_step(1);
    end
    model.error($sformatf("peer %0d not synchronised after %0d cycles", n, limit));
  endtask

  // Peers come up through the restart protocol, then only the case moves
  task automatic start_directed(string name, int peers, cfg_t c);
    phase_t p;
    p = '{
        name: name,
        cycles: 0,
        peers: peers,
        class_mask: 15,
        demand_pct: 0,
        top_pct: 0,
        backlog: 0,
        late_pct: 0,
        return_pct: 0,
        plan_pct: 0,
        deaf_pct: 0,
        ready_pct: 100,
        vs_gap_pct: 0,
        free_min: 0,
        free_max: 0,
        full_chunks: 1,
        owner_mode: 0,
        packet_max: 2,
        mid_reset: 0,
        toggle_peer: 0,
        disabled_start: 0
    };
    ph = p;
    model = new();
    for (int k = 0; k < 3; k++) packets_done[k] = 0;
    manual = 1;
    grant_loss_pct = 0;
    lost_grants = 0;
    free_plan.delete();
    apply_reset();
    cfg = c;
    model.holdoff_end = reset_cycle + 2 * longint'(cfg.guard_time);
    model.top_traffic = 1'b1;
    pick_peers(peers);
    for (int n = 0; n < NUM_NODES; n++) src_guard[n] = '0;
    traffic_on = 0;
    cfg.enable = 1'b1;
    model.set_cfg(cfg);
    ctrl_step(2 * int'(cfg.guard_time));
    foreach (active_nodes[k]) wait_synced(active_nodes[k], 3000);
  endtask

  task automatic finish_directed();
    ph.ready_pct   = 100;
    grant_loss_pct = 0;
    ctrl_step(int'(cfg.guard_time) + 1000);
    model.final_check(cnt_done, cnt_repeat, cnt_stale);
    finish_phase();
    manual = 0;
  endtask

  task automatic free_all(ctx_t ctx, int gap);
    for (int t = 0; t < 4 * ROB_CHUNKS && rob_unpassed(ctx) > 0; t++) begin
      free_plan.push_back(ctx);
      ctrl_step(gap);
    end
  endtask

  // A VOQ_STATE of one context in every cycle while it is granted every other cycle. The
  // demand moves a chunk per report and, in every other round, then repeats, so each stage
  // must see the other's write of the same or the previous cycle: a stale G grants beyond
  // the demand, a stale D stops short of it when no report follows.
  task automatic case_vs_commit();
    cfg_t c;
    ctx_t x;
    c = directed_cfg();
    c.class_pool[0] = PCHUNK_CNT_W'(ROB_CHUNKS / 4);
    start_directed("vs_commit", 1, c);
    x = voq_of(node_t'(active_nodes[0]), 2'd0);
    for (int round = 0; round < 12; round++) begin
      int steps = 2 + round % 3;
      int repeats = (round % 2 == 0) ? 10 + round : 0;
      int base = int'(model.gedge[x]);
      for (int i = 1; i <= steps; i++) begin
        set_demand(x, 4 * (base + i) - 1 - (round / 2) % 2);
        ctrl_step(1);
      end
      for (int i = 0; i < repeats; i++) begin
        set_demand(x, 4 * (base + steps) - 1 - (round / 2) % 2);
        ctrl_step(1);
      end
      ctrl_step(80);
      if (int'(model.gedge[x]) != base + steps) begin
        model.error(
            $sformatf(
            "vs_commit round %0d: G %0d, demand wants %0d", round, model.gedge[x], base + steps));
      end
      free_all(x, 3);
    end
    finish_directed();
  endtask

  // Owner of class c for the directed owner cases
  function automatic void set_owner(int c, int n);
    rob_owner_valid[c] = 1'b1;
    rob_owner_node[c]  = node_t'(n);
  endfunction

  function automatic void expect_edge(string name, ctx_t ctx, int edge_no);
    if (int'(model.gedge[ctx]) != edge_no) begin
      model.error($sformatf(
                  "%s: ctx %0d at G %0d, expected %0d", name, ctx, model.gedge[ctx], edge_no));
    end
  endfunction

  // Chunks out exactly up to the spare
  function automatic void expect_spare_out(string what);
    if (model.outstanding != ROB_CHUNKS - SPARE_CHUNKS) begin
      model.error(
          $sformatf(
          "%s: %0d chunks out, expected %0d", what, model.outstanding, ROB_CHUNKS - SPARE_CHUNKS));
    end
  endfunction

  // Release the cells of the context's oldest held chunk, so E passes it
  task automatic pass_chunk(ctx_t ctx);
    src_sent[ctx] = {model.gedge[ctx] - chunk_no_t'(rob_unpassed(ctx) - 1), 2'b00};
    free_plan.push_back(ctx);
    ctrl_step(40);
  endtask

  // OWNER_RESERVE 0: the owner of class 0 pauses at a chunk boundary holding nothing, and
  // another source asks for more than the pool. It is granted one chunk only, and every
  // chunk the owner passes is followed by the next one.
  task automatic case_owner_reserve_zero();
    cfg_t c;
    ctx_t a;
    ctx_t b;
    c = directed_cfg();
    c.owner_reserve = '0;
    c.class_pool[0] = PCHUNK_CNT_W'(2);
    start_directed("owner_reserve_zero", 2, c);
    a = voq_of(node_t'(active_nodes[0]), 2'd0);
    b = voq_of(node_t'(active_nodes[1]), 2'd0);
    set_demand(a, 8);
    ctrl_step(100);
    set_owner(0, active_nodes[0]);
    repeat (2) pass_chunk(a);
    set_demand(b, 8);
    ctrl_step(200);
    if (model.held[b] != 1) begin
      model.error($sformatf(
                  "owner_reserve_zero: other source holds %0d chunks, expected 1", model.held[b]));
    end
    set_demand(a, 40);
    for (int k = 0; k < 8; k++) begin
      ctrl_step(100);
      expect_edge("owner_reserve_zero", a, 3 + k);
      pass_chunk(a);
    end
    expect_edge("owner_reserve_zero", b, 1);
    rob_owner_valid[0] = 1'b0;
    ctrl_step(100);
    expect_edge("owner_reserve_zero", b, 2);
    free_all(b, 3);
    finish_directed();
  endtask

  // STANDING 0: the sources that do not own class 3 leave the owner one chunk of
  // CLASS_POOL[3], and the owner gets its next chunk after each pass.
  task automatic case_standing_zero();
    cfg_t c;
    ctx_t x;
    ctx_t y;
    ctx_t z;
    c = directed_cfg();
    c.standing_credit = '0;
    c.owner_reserve = PCHUNK_CNT_W'(1);
    c.class_pool[3] = PCHUNK_CNT_W'(2);
    start_directed("standing_zero", 3, c);
    x = voq_of(node_t'(active_nodes[0]), 2'd3);
    y = voq_of(node_t'(active_nodes[1]), 2'd3);
    z = voq_of(node_t'(active_nodes[2]), 2'd3);
    set_demand(x, 4);
    ctrl_step(100);
    expect_edge("standing_zero", x, 1);
    set_owner(3, active_nodes[0]);
    ctrl_step(20);
    set_demand(y, 12);
    set_demand(z, 12);
    ctrl_step(300);
    if (model.held[y] + model.held[z] != 1) begin
      model.error(
          $sformatf(
          "standing_zero: other sources hold %0d chunks, expected 1", model.held[y] + model.held[z]
          ));
    end
    set_demand(x, 20);
    rob_stall = 1;
    for (int k = 0; k < 4; k++) begin
      pass_chunk(x);
      ctrl_step(100);
      expect_edge("standing_zero", x, 2 + k);
    end
    rob_stall = 0;
    rob_owner_valid[3] = 1'b0;
    ctrl_step(200);
    free_all(x, 3);
    free_all(y, 3);
    free_all(z, 3);
    finish_directed();
  endtask

  // Credit return of class 3, as the sources send it with STANDING 0
  function automatic void return_rest(ctx_t ctx);
    vs_msg_t m;
    seq_t boundary = {src_sent[ctx][15:2] + 1'b1, 2'b00};
    m.peer = voq_node(ctx);
    m.cls = voq_class(ctx);
    m.epoch = src_epoch[voq_node(ctx)];
    m.skip = src_sent[ctx];
    m.sent = boundary;
    m.demand = boundary;
    m.restart = 1'b0;
    src_sent[ctx] = boundary;
    src_demand[ctx] = boundary;
    src_reported[ctx] = boundary;
    vs_queue.push_back(m);
  endfunction

  // STANDING 0 and CLASS_POOL[3] 2: two sources end their class 3 packets inside their one
  // chunk each and a third waits. Each returned range goes to rob as a class 0 range does, and
  // once rob has passed the chunk, the held count and the pool count let the third in.
  task automatic case_class3_return();
    cfg_t c;
    ctx_t x;
    ctx_t y;
    ctx_t z;
    c = directed_cfg();
    c.standing_credit = '0;
    c.owner_reserve = PCHUNK_CNT_W'(1);
    c.class_pool[3] = PCHUNK_CNT_W'(2);
    start_directed("class3_return", 3, c);
    x = voq_of(node_t'(active_nodes[0]), 2'd3);
    y = voq_of(node_t'(active_nodes[1]), 2'd3);
    z = voq_of(node_t'(active_nodes[2]), 2'd3);
    foreach (active_nodes[k]) begin
      if (!src_return3[active_nodes[k]]) begin
        model.error($sformatf("class3_return: peer %0d told of standing credit", active_nodes[k]));
      end
    end
    set_demand(x, 2);
    set_demand(y, 3);
    ctrl_step(100);
    expect_edge("class3_return", x, 1);
    expect_edge("class3_return", y, 1);
    src_sent[x] = seq_t'(2);
    src_sent[y] = seq_t'(3);
    set_demand(z, 4);
    ctrl_step(300);
    expect_edge("class3_return", z, 0);

    return_rest(x);
    ctrl_step(20);
    if (edge_last[x].skip != seq_t'(2) || edge_last[x].sent != seq_t'(4)) begin
      model.error($sformatf(
                  "class3_return: rob given skip %0d sent %0d, expected 2 and 4",
                  edge_last[x].skip,
                  edge_last[x].sent
                  ));
    end
    expect_edge("class3_return", z, 0);
    free_plan.push_back(x);
    ctrl_step(100);
    if (model.held[x] != 0) begin
      model.error($sformatf("class3_return: returned chunk still held (%0d)", model.held[x]));
    end
    expect_edge("class3_return", z, 1);

    return_rest(y);
    free_plan.push_back(y);
    set_demand(z, 8);
    ctrl_step(100);
    expect_edge("class3_return", z, 2);
    free_all(z, 3);
    finish_directed();
  endtask

  // STANDING 1 with CLASS_POOL[3] taken by another source: the owner's released cells still
  // hold their chunks while the egress port is stalled, and the standing credit is renewed
  // after each pass all the same.
  task automatic case_renew_stalled();
    cfg_t c;
    ctx_t a;
    ctx_t b;
    c = directed_cfg();
    c.standing_credit = 3'd1;
    c.class_pool[3] = PCHUNK_CNT_W'(4);
    start_directed("renew_stalled", 2, c);
    a = voq_of(node_t'(active_nodes[0]), 2'd3);
    b = voq_of(node_t'(active_nodes[1]), 2'd3);
    set_demand(b, 30);
    ctrl_step(300);
    expect_edge("renew_stalled", b, 5);
    set_owner(3, active_nodes[0]);
    set_demand(a, 16);
    ctrl_step(100);
    expect_edge("renew_stalled", a, 1);
    rob_stall = 1;
    for (int k = 0; k < 3; k++) begin
      pass_chunk(a);
      ctrl_step(60);
      expect_edge("renew_stalled", a, 2 + k);
      if (rob_chunks[a].size() != 2 + k) begin
        model.error($sformatf(
                    "renew_stalled: %0d chunks of the owner in rob, expected %0d",
                    rob_chunks[a].size(),
                    2 + k
                    ));
      end
    end
    expect_edge("renew_stalled", b, 5);
    rob_stall = 0;
    rob_owner_valid[3] = 1'b0;
    ctrl_step(100);
    free_all(a, 3);
    free_all(b, 3);
    finish_directed();
  endtask

  // A pool as large as the buffer: another source stops where SPARE_CHUNKS free chunks are
  // left, and the owner takes its next chunks from them while its passed chunks wait for a
  // stalled port.
  task automatic case_spare_owner();
    cfg_t c;
    ctx_t a;
    ctx_t b;
    c = directed_cfg();
    c.owner_reserve = PCHUNK_CNT_W'(1);
    c.class_pool[0] = PCHUNK_CNT_W'(ROB_CHUNKS - 2);
    start_directed("spare_owner", 2, c);
    a = voq_of(node_t'(active_nodes[0]), 2'd0);
    b = voq_of(node_t'(active_nodes[1]), 2'd0);
    set_owner(0, active_nodes[0]);
    ctrl_step(20);
    set_demand(b, 4 * ROB_CHUNKS);
    ctrl_step(40 * ROB_CHUNKS);
    expect_spare_out("spare_owner");
    set_demand(a, 4 * 8);
    ctrl_step(100);
    expect_edge("spare_owner", a, 1);
    rob_stall = 1;
    for (int k = 0; k < 5; k++) begin
      pass_chunk(a);
      ctrl_step(60);
      expect_edge("spare_owner", a, 2 + k);
    end
    rob_stall = 0;
    rob_owner_valid[0] = 1'b0;
    ctrl_step(200);
    free_all(a, 3);
    free_all(b, 3);
    finish_directed();
  endtask

  // Pools and standing credit add up to the buffer with four peers, so the spare rule is on. The
  // owner of class 0 holds its last chunk and another source fills the buffer up to the spare.
  // Two more peers enabled now are answered with their standing chunks held back, the owner
  // still gets a next chunk for each chunk it passes while the port is stalled, and the held-back
  // chunks reach the new peers in later GRANTs once the spare is free again.
  task automatic case_spare_restart();
    localparam int Standing = 4;
    cfg_t c;
    ctx_t a;
    ctx_t b;
    int   late[$];
    c = directed_cfg();
    c.standing_credit = 3'(Standing);
    c.owner_reserve = PCHUNK_CNT_W'(1);
    for (int k = 1; k < NUM_CLASSES; k++) c.class_pool[k] = PCHUNK_CNT_W'(1);
    c.class_pool[0] = PCHUNK_CNT_W'(ROB_CHUNKS - 4 * Standing - 3);
    start_directed("spare_restart", 2, c);
    a = voq_of(node_t'(active_nodes[0]), 2'd0);
    b = voq_of(node_t'(active_nodes[1]), 2'd0);
    set_demand(a, 4);
    ctrl_step(100);
    expect_edge("spare_restart", a, 1);
    set_owner(0, active_nodes[0]);
    ctrl_step(20);
    // Exactly the chunks that leave SPARE_CHUNKS free
    set_demand(b, 4 * (ROB_CHUNKS - SPARE_CHUNKS - 2 * Standing - 1));
    ctrl_step(40 * ROB_CHUNKS);
    expect_spare_out("spare_restart, before the restarts");

    // Two more peers restart into the full buffer
    for (int n = 0; n < NUM_NODES && late.size() < 2; n++) begin
      if (!cfg.peer_mask[n]) late.push_back(n);
    end
    foreach (late[k]) begin
      cfg.peer_mask[late[k]] = 1'b1;
      active_nodes.push_back(late[k]);
    end
    model.set_cfg(cfg);
    foreach (late[k]) wait_synced(late[k], 4000);
    ctrl_step(50);
    expect_spare_out("spare_restart, after the restarts");
    foreach (late[k]) begin
      ctx_t x = voq_of(node_t'(late[k]), 2'd3);
      if (src_gedge[x] != '0) begin
        model.error($sformatf(
                    "spare_restart: peer %0d adopted edge %0d, expected 0", late[k], src_gedge[x]));
      end
    end

    // The owner passes six chunks into a stalled port
    set_demand(a, 4 * 8);
    ctrl_step(100);
    expect_edge("spare_restart", a, 1);
    rob_stall = 1;
    for (int k = 0; k < 6; k++) begin
      pass_chunk(a);
      ctrl_step(60);
      expect_edge("spare_restart", a, 2 + k);
    end
    rob_stall = 0;
    rob_owner_valid[0] = 1'b0;
    ctrl_step(200);
    free_all(a, 3);
    free_all(b, 3);
    ctrl_step(300);
    foreach (late[k]) begin
      ctx_t x = voq_of(node_t'(late[k]), 2'd3);
      expect_edge("spare_restart", x, Standing);
      if (int'(src_gedge[x]) != Standing) begin
        model.error(
            $sformatf(
            "spare_restart: peer %0d holds edge %0d, expected %0d", late[k], src_gedge[x], Standing
            ));
      end
    end
    finish_directed();
  endtask

  // Class 3 beyond its standing credit: chunks are freed as soon as rob holds them while new
  // grants land, so frees and grants of one context meet in consecutive cycles in both
  // orders and a free arrives in the cycle of a pick. Once demand is met, standing renewal
  // must leave exactly STANDING chunks held, which a held count off by one misses.
  task automatic case_free_realloc();
    cfg_t c;
    ctx_t x;
    int   demand;
    int   standing = 2;
    c = directed_cfg();
    c.standing_credit = 3'(standing);
    c.class_pool[3] = PCHUNK_CNT_W'(4);
    start_directed("free_realloc", 1, c);
    x = voq_of(node_t'(active_nodes[0]), 2'd3);
    demand = 4 * (int'(model.gedge[x]) + 8);
    set_demand(x, demand);
    for (int t = 0; t < 800; t++) begin
      if (rob_unpassed(x) > 0 && free_plan.size() == 0 && (t % 7 != 3)) begin
        free_plan.push_back(x);
      end
      if (4 * int'(model.gedge[x]) + 16 > demand) begin
        demand += 16;
        set_demand(x, demand);
      end
      ctrl_step(1);
    end
    for (int t = 0; t < 4000; t++) begin
      if (rob_unpassed(x) <= standing && !seq_lt({model.gedge[x], 2'b00}, seq_t'(demand))) break;
      if (t % 20 == 0) free_plan.push_back(x);
      ctrl_step(1);
    end
    ctrl_step(100);
    if (model.held[x] != standing) begin
      model.error(
          $sformatf(
          "free_realloc: %0d chunks held after renewal, expected %0d", model.held[x], standing));
    end
    finish_directed();
  endtask

  // A source restarts while its contexts are hungry and waiting for pool room, with reports
  // of the old epoch and frees still arriving. Nothing of classes 0 to 2 may be granted again
  // before a report of the new epoch, and grants then start from chunk 0.
  task automatic case_clear_race();
    cfg_t c;
    int   n;
    c = directed_cfg();
    for (int k = 0; k < 3; k++) c.class_pool[k] = PCHUNK_CNT_W'(3);
    c.owner_reserve = PCHUNK_CNT_W'(1);
    start_directed("clear_race", 2, c);
    n = active_nodes[0];
    for (int k = 0; k < NUM_CLASSES; k++) set_demand(voq_of(node_t'(n), class_t'(k)), 4 * 40);
    ctrl_step(100);
    // Past the guard time of the last answer, so the destination takes it as a new restart
    ctrl_step(int'(cfg.guard_time));
    source_restart(n);
    for (int t = 0; t < 60; t++) begin
      vs_msg_t m;
      ctx_t ctx = voq_of(node_t'(n), class_t'(t % NUM_CLASSES));
      m.peer = node_t'(n);
      m.cls = class_t'(t % NUM_CLASSES);
      m.epoch = src_epoch[n];
      m.sent = '0;
      m.demand = seq_t'(4 * 40 + t);
      m.skip = '0;
      m.restart = 1'b0;
      if (t < 20) vs_queue.push_back(m);
      // rob frees only chunks granted before the flush, never the new standing chunks
      if (model.pstate[n] == PS_FLUSHED) free_plan.delete();
      else if (t % 3 == 0 && rob_unpassed(ctx) > 0) free_plan.push_back(ctx);
      ctrl_step(1);
    end
    wait_synced(n, 4000);
    ctrl_step(200);
    for (int k = 0; k < 3; k++) begin
      if (model.gedge[voq_of(node_t'(n), class_t'(k))] != '0) begin
        model.error($sformatf("clear_race: class %0d of peer %0d granted before a report", k, n));
      end
    end
    set_demand(voq_of(node_t'(n), 2'd1), 6);
    ctrl_step(100);
    if (model.gedge[voq_of(node_t'(n), 2'd1)] != chunk_no_t'(2)) begin
      model.error($sformatf(
                  "clear_race: class 1 of peer %0d at G %0d after the restart",
                  n,
                  model.gedge[voq_of(
                      node_t'(n), 2'd1
                  )]
                  ));
    end
    finish_directed();
  endtask

  // One source wants far more than its cap allows while chunks come back at once, so grants
  // to it must come exactly SOURCE_CAP cycles apart: the model checks the minimum and the
  // count over a window checks that the cap ends on time.
  task automatic case_source_cap();
    cfg_t c;
    ctx_t x;
    int   cap = 9;
    int   window = 900;
    int   allocs_start;
    int   granted;
    c = directed_cfg();
    c.source_cap = timer_t'(cap);
    c.class_pool[0] = PCHUNK_CNT_W'(ROB_CHUNKS / 4);
    start_directed("source_cap", 1, c);
    x = voq_of(node_t'(active_nodes[0]), 2'd0);
    set_demand(x, 4 * 4000);
    ctrl_step(50);
    allocs_start = model.n_alloc;
    for (int t = 0; t < window; t++) begin
      if (rob_unpassed(x) > 1 && free_plan.size() == 0) free_plan.push_back(x);
      ctrl_step(1);
    end
    granted = model.n_alloc - allocs_start;
    $display("    %0d grants in %0d cycles at a cap of %0d", granted, window, cap);
    if (granted < window / cap - 2 || granted > window / cap + 1) begin
      model.error($sformatf("source_cap: %0d grants in %0d cycles, cap %0d", granted, window, cap));
    end
    free_all(x, 2);
    finish_directed();
  endtask

  // Three sources want more than a long cap allows, so three grants land within one cap
  // interval and the third cap end goes past the two-entry head buffer into the register file.
  task automatic case_cap_sources();
    cfg_t c;
    ctx_t x[3];
    int cap = 60;
    int window = 1200;
    int allocs_start;
    int granted;
    c = directed_cfg();
    c.source_cap = timer_t'(cap);
    c.class_pool[0] = PCHUNK_CNT_W'(ROB_CHUNKS / 4);
    start_directed("cap_sources", 3, c);
    foreach (x[k]) begin
      x[k] = voq_of(node_t'(active_nodes[k]), 2'd0);
      set_demand(x[k], 4 * 4000);
    end
    allocs_start = model.n_alloc;
    for (int t = 0; t < window; t++) begin
      foreach (x[k])
      if (rob_chunks[x[k]].size() > 1 && free_plan.size() < 3) free_plan.push_back(x[k]);
      ctrl_step(1);
    end
    granted = model.n_alloc - allocs_start;
    $display("    %0d grants to three sources in %0d cycles at a cap of %0d", granted, window, cap);
    if (granted < 3 * (window / cap - 2) || granted > 3 * (window / cap + 1)) begin
      model.error($sformatf("cap_sources: %0d grants in %0d cycles, cap %0d", granted, window, cap
                  ));
    end
    foreach (x[k]) free_all(x[k], 2);
    finish_directed();
  endtask

  // The egress owners of classes 0 and 1 change in one cycle, and class 1 changes again one to
  // three cycles later. The count fetch of class 1 waits a cycle behind class 0, so at a gap of
  // two it returns for a context that no longer owns the class and must be dropped.
  task automatic case_owner_swap();
    cfg_t c;
    c = directed_cfg();
    c.class_pool[0] = PCHUNK_CNT_W'(ROB_CHUNKS / 8);
    c.class_pool[1] = PCHUNK_CNT_W'(ROB_CHUNKS / 8);
    start_directed("owner_swap", 3, c);
    foreach (active_nodes[k]) begin
      set_demand(voq_of(node_t'(active_nodes[k]), 2'd0), 4 * 2);
      set_demand(voq_of(node_t'(active_nodes[k]), 2'd1), 4 * 2);
    end
    ctrl_step(200);
    for (int round = 0; round < 12; round++) begin
      rob_owner_valid[0] = 1'b1;
      rob_owner_node[0]  = node_t'(active_nodes[round%3]);
      rob_owner_valid[1] = 1'b1;
      rob_owner_node[1]  = node_t'(active_nodes[(round+2)%3]);
      ctrl_step(1 + round % 3);
      rob_owner_node[1] = node_t'(active_nodes[(round+1)%3]);
      ctrl_step(20);
    end
    for (int cls = 0; cls < 2; cls++) rob_owner_valid[cls] = 1'b0;
    foreach (active_nodes[k]) begin
      free_all(voq_of(node_t'(active_nodes[k]), 2'd0), 2);
      free_all(voq_of(node_t'(active_nodes[k]), 2'd1), 2);
    end
    finish_directed();
  endtask

  // GRANTs are lost while resyncs of the same contexts race new grants and ltx holds the
  // queue. Once losses stop, one resync per context must bring every source to the G placed.
  task automatic case_grant_loss();
    cfg_t c;
    ctx_t set[$];
    c = directed_cfg();
    for (int k = 0; k < 3; k++) c.class_pool[k] = PCHUNK_CNT_W'(ROB_CHUNKS / 4);
    start_directed("grant_loss", 2, c);
    foreach (active_nodes[k]) begin
      set.push_back(voq_of(node_t'(active_nodes[k]), 2'd0));
      set.push_back(voq_of(node_t'(active_nodes[k]), 2'd1));
    end
    grant_loss_pct = 30;
    ph.ready_pct   = 50;
    for (int t = 0; t < 1500; t++) begin
      ctx_t ctx = set[rand_range(0, set.size()-1)];
      if (chance(50) && seq_lt(src_demand[ctx], {src_gedge[ctx], 2'b00} + seq_t'(64))) begin
        set_demand(ctx, int'(src_demand[ctx]) + rand_range(1, 8));
      end else if (chance(30)) begin
        send_vs(ctx, 1'b0);
      end
      if (t % 4 == 0) begin
        ctx_t f = set[rand_range(0, set.size()-1)];
        if (rob_unpassed(f) > 0) free_plan.push_back(f);
      end
      ctrl_step(1);
    end
    grant_loss_pct = 0;
    ph.ready_pct   = 100;
    ctrl_step(100);
    foreach (set[k]) begin
      send_vs(set[k], 1'b0);
      ctrl_step(1);
    end
    ctrl_step(300);
    foreach (set[k]) begin
      if (src_gedge[set[k]] != model.gedge[set[k]]) begin
        model.error($sformatf(
                    "grant_loss: source of ctx %0d at G %0d, placed %0d",
                    set[k],
                    src_gedge[set[k]],
                    model.gedge[set[k]]
                    ));
      end
    end
    if (lost_grants == 0) model.error("grant_loss: no GRANT was lost");
    $display("    %0d GRANTs lost", lost_grants);
    finish_directed();
  endtask

  // A source repeats its report of a VOQ at the next resync lap after the sent edge
  // moved, also when the VOQ is empty. Here the flow stops on a chunk boundary and the
  // report with its final sent edge was lost, so the destination holds the edge of the
  // cell before. The first repeat must pass the final edge to rob with an empty
  // returned range. Every repeat must be answered with the current G, and none may be
  // counted as STALE_VS or grant more than the demand.
  task automatic repeat_check(ctx_t x, seq_t sent, chunk_no_t edge_no, int allocs, int stale);
    int grants_before;
    int edges_before;
    grants_before = grants_seen[x];
    edges_before  = edges_seen[x];
    send_vs(x, 1'b0);
    ctrl_step(100);
    if (grants_seen[x] == grants_before || grant_last_edge[x] != edge_no) begin
      model.error($sformatf(
                  "repeat_vs: %0d answers, last edge %0d, G %0d",
                  grants_seen[x] - grants_before,
                  grant_last_edge[x],
                  edge_no
                  ));
    end
    if (edges_seen[x] != edges_before + 1 || edge_last[x].sent != sent ||
        edge_last[x].skip != sent) begin
      model.error($sformatf(
                  "repeat_vs: %0d edges to rob, last sent %0d skip %0d, expected %0d",
                  edges_seen[x] - edges_before,
                  edge_last[x].sent,
                  edge_last[x].skip,
                  sent
                  ));
    end
    if (model.n_alloc != allocs || model.gedge[x] != edge_no || cnt_stale != stale) begin
      model.error($sformatf(
                  "repeat_vs: %0d grants, G %0d, %0d STALE_VS after the repeat",
                  model.n_alloc - allocs,
                  model.gedge[x],
                  cnt_stale - stale
                  ));
    end
  endtask

  task automatic case_repeat_vs();
    cfg_t c;
    ctx_t x;
    int allocs;
    int stale;
    chunk_no_t edge_no;
    c = directed_cfg();
    start_directed("repeat_vs", 1, c);
    for (int cls = 0; cls < NUM_CLASSES; cls += 3) begin
      x = voq_of(node_t'(active_nodes[0]), class_t'(cls));
      set_demand(x, 4 * int'(model.gedge[x]) + 8);
      ctrl_step(100);
      edge_no = model.gedge[x];
      src_sent[x] = {edge_no, 2'b00} - seq_t'(1);
      src_demand[x] = {edge_no, 2'b00};
      send_vs(x, 1'b0);
      ctrl_step(100);
      allocs = model.n_alloc;
      stale = cnt_stale;
      src_sent[x] = {edge_no, 2'b00};
      repeat_check(x, src_sent[x], edge_no, allocs, stale);
      repeat_check(x, src_sent[x], edge_no, allocs, stale);
      free_all(x, 3);
    end
    finish_directed();
  endtask

  // The source holds a shorter guard time than ours. A re-enabled source restarts with our
  // current epoch and a reset one with epoch 0, both after its own guard time and inside ours,
  // and both are new restarts, while a repeat inside its window is still answered as one. A
  // VOQ_STATE of the old epoch that reaches the draining context gets no answer.
  task automatic case_peer_guard();
    cfg_t c;
    int n;
    int done;
    int repeats;
    vs_msg_t m;
    c = directed_cfg();
    c.guard_time = timer_t'(3000);
    c.drain_time = timer_t'(1500);
    start_directed("peer_guard", 1, c);
    n = active_nodes[0];
    src_guard[n] = timer_t'(600);

    // Re-enabled source
    ctrl_step(1000);
    done = model.exp_done;
    source_restart(n);
    wait_synced(n, 6000);
    if (model.exp_done != done + 1) model.error("peer_guard: re-enabled source not restarted");

    // Repeat inside the window
    ctrl_step(300);
    repeats = model.exp_repeat;
    send_vs(voq_of(node_t'(n), 2'd3), 1'b1);
    ctrl_step(200);
    if (model.exp_repeat != repeats + 1) model.error("peer_guard: repeat not answered as one");

    // Reset source, and a report of the old epoch during the drain
    ctrl_step(1000);
    m.peer = node_t'(n);
    m.cls = 2'd1;
    m.epoch = src_epoch[n];
    m.sent = '0;
    m.demand = seq_t'(8);
    m.skip = '0;
    m.restart = 1'b0;
    src_epoch[n] = '0;
    done = model.exp_done;
    source_restart(n);
    ctrl_step(400);
    vs_queue.push_back(m);
    wait_synced(n, 6000);
    if (model.exp_done != done + 1) model.error("peer_guard: reset source not restarted");
    finish_directed();
  endtask

  // Both ends hold the largest guard time. After a full wrap of a timer and a little more, a
  // reset source's RESTART with epoch 0 must be a new restart, because the window has passed
  // even though a 20-bit stamp would read a young age.
  task automatic case_guard_wrap();
    cfg_t c;
    int   n;
    int   done;
    c = directed_cfg();
    start_directed("guard_wrap", 1, c);
    n = active_nodes[0];

    // Restart inside the largest window
    cfg.guard_time = '1;
    model.set_cfg(cfg);
    done = model.exp_done;
    source_restart(n);
    wait_synced(n, 3000);
    if (model.exp_done != done + 1) model.error("guard_wrap: first restart not taken");

    // Reset source past the wrap
    ctrl_step((1 << TIMER_W) + 3000);
    src_epoch[n] = '0;
    done = model.exp_done;
    source_restart(n);
    wait_synced(n, 3000);
    if (model.exp_done != done + 1)
      model.error("guard_wrap: restart after the wrap taken as a repeat");

    cfg.guard_time = c.guard_time;
    model.set_cfg(cfg);
    finish_directed();
  endtask

  // Take every peer or one peer out of service, as software may
  function automatic void disable_peers(bit block, int n);
    if (block) cfg.enable = 1'b0;
    else cfg.peer_mask[n] = 1'b0;
    model.set_cfg(cfg);
    foreach (active_nodes[k]) begin
      if (block || active_nodes[k] == n) src_state[active_nodes[k]] = SRC_IDLE;
    end
  endfunction

  // ltx holds the GRANT output while GRANTs of two classes of one peer wait at the output, in
  // the skid register and in the pending bits. The block, or that peer, is disabled and enabled
  // again after the guard time. Nothing built before the disable may leave after it: the model
  // takes a GRANT of a flow or an answer to an unsynchronised peer as an error.
  task automatic case_disable_held(bit block);
    cfg_t c;
    int   n;
    c = directed_cfg();
    start_directed(block ? "disable_held" : "peer_clear_held", 2, c);
    n = active_nodes[0];
    ph.ready_pct = 0;
    set_demand(voq_of(node_t'(n), 2'd0), 12);
    set_demand(voq_of(node_t'(n), 2'd1), 12);
    ctrl_step(60);
    if (!grant_valid || grant.peer != node_t'(n) || grant.restart || grant.restart_ack) begin
      model.error("disable_held: no GRANT of a flow held at the output");
    end
    disable_peers(block, n);
    ctrl_step(int'(cfg.guard_time) + 50);
    if (block) cfg.enable = 1'b1;
    else cfg.peer_mask[n] = 1'b1;
    model.set_cfg(cfg);
    ctrl_step(1 + int'($urandom % 20));
    ph.ready_pct = 100;
    foreach (active_nodes[k]) wait_synced(active_nodes[k], 4000);
    finish_directed();
  endtask

  // Peer n is cleared and peer m two cycles later, so m's flush waits behind n's, which takes
  // DRAIN_TIME. m is set again, ignores our GRANT RESTART, and its VOQ_STATE RESTART reaches the
  // restart stage offset cycles from the pick of its flush. It must start a restart at any
  // offset. The pick falls on offset 0, two cycles past the drain after n's flush_done.
  task automatic case_restart_at_pick(int offset);
    cfg_t c;
    int   n;
    int   m;
    c = directed_cfg();
    c.drain_time = timer_t'(500);
    start_directed($sformatf("restart_at_pick %0d", offset), 2, c);
    n = active_nodes[0];
    m = active_nodes[1];
    src_deaf[m] = 1000;
    flush_done_cycle = 0;
    disable_peers(0, n);
    ctrl_step(2);
    disable_peers(0, m);
    for (int t = 0; t < 200 && flush_done_cycle == 0; t++) ctrl_step(1);
    if (flush_done_cycle == 0) model.error("restart_at_pick: flush of the first peer not done");
    ctrl_step(int'(cfg.guard_time) + 10);
    cfg.peer_mask[m] = 1'b1;
    model.set_cfg(cfg);
    while (cycle < flush_done_cycle + longint'(cfg.drain_time) + 1 + longint'(offset)) begin
      ctrl_step(1);
    end
    src_deaf[m] = 0;
    source_restart(m);
    ctrl_step(4);
    wait_synced(m, 4000);
    cfg.peer_mask[n] = 1'b1;
    model.set_cfg(cfg);
    wait_synced(n, 4000);
    finish_directed();
  endtask

  // STANDING is written while the block is disabled and a class 3 context holds two chunks
  // beyond its standing credit, which the flush then passes. After the restart the context must
  // get the whole of CLASS_POOL[3] beyond the new standing credit.
  task automatic case_standing_write(int old_value, int new_value);
    cfg_t c;
    ctx_t x;
    int   pool;
    c = directed_cfg();
    c.standing_credit = 3'(old_value);
    pool = int'(c.class_pool[3]);
    start_directed($sformatf("standing_write %0d to %0d", old_value, new_value), 2, c);
    x = voq_of(node_t'(active_nodes[0]), 2'd3);
    set_demand(x, 4 * (old_value + 2));
    ctrl_step(100);
    expect_edge("standing_write", x, old_value + 2);
    disable_peers(1, 0);
    ctrl_step(1 + int'($urandom % 6));
    cfg.standing_credit = 3'(new_value);
    model.set_cfg(cfg);
    ctrl_step(int'(cfg.guard_time) + 50);
    cfg.enable = 1'b1;
    model.set_cfg(cfg);
    foreach (active_nodes[k]) wait_synced(active_nodes[k], 4000);
    set_demand(x, 4 * (new_value + pool));
    ctrl_step(200);
    expect_edge("standing_write", x, new_value + pool);
    free_all(x, 3);
    finish_directed();
  endtask

  initial begin
    int seed;
    phase_t p;
    cfg_t c;
    longint t0;
    longint a0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("seed %0d, %0d contexts, %0d chunks", seed, NUM_CTX, ROB_CHUNKS);
    cycle = 0;
    in_reset = 1;
    rst_n = 1'b0;
    cfg = '0;
    vs = '0;
    free = '0;
    owner_node = '0;
    for (int i = 0; i < NUM_CTX; i++) src_old_valid[i] = 0;
    for (int i = 0; i < NUM_CTX; i++) grants_seen[i] = 0;
    for (int i = 0; i < NUM_CTX; i++) edges_seen[i] = 0;
    manual = 0;
    grant_loss_pct = 0;
    model = new();

    // Mixed traffic with restarts, repeats, late reports and a reset under traffic
    p = '{
        name: "mixed",
        cycles: 18000,
        peers: 12,
        class_mask: 15,
        demand_pct: 70,
        top_pct: 100,
        backlog: 120,
        late_pct: 15,
        return_pct: 20,
        plan_pct: 60,
        deaf_pct: 30,
        ready_pct: 60,
        vs_gap_pct: 30,
        free_min: 4,
        free_max: 300,
        full_chunks: 0,
        owner_mode: 0,
        packet_max: 8,
        mid_reset: 1,
        toggle_peer: 1,
        disabled_start: 300
    };
    c = base_cfg();
    if (chance(50)) c.source_cap = timer_t'(rand_range(2, 12));
    c.standing_credit = 3'(rand_range(1, 3));
    run_phase(p, c);
    if (model.n_epoch_skips == 0 || model.n_repeat_moved == 0 || model.n_guard_renewed == 0 ||
        model.n_holdoff_ignored == 0 || model.n_peer_window == 0) begin
      $display("ERROR phase mixed missed a restart case");
      total_errors++;
    end

    // Pools larger than the buffer: free chunks are the limit
    p = '{
        name: "buffer",
        cycles: 8000,
        peers: 16,
        class_mask: 15,
        demand_pct: 90,
        top_pct: 5,
        backlog: 400,
        late_pct: 2,
        return_pct: 5,
        plan_pct: 0,
        deaf_pct: 0,
        ready_pct: 80,
        vs_gap_pct: 10,
        free_min: 200,
        free_max: 900,
        full_chunks: 0,
        owner_mode: 0,
        packet_max: 8,
        mid_reset: 0,
        toggle_peer: 0,
        disabled_start: 0
    };
    c = base_cfg();
    c.pacer_rate = RATE_W'(4095);
    for (int k = 0; k < NUM_CLASSES; k++) c.class_pool[k] = PCHUNK_CNT_W'(ROB_CHUNKS);
    c.owner_reserve = '0;
    run_phase(p, c);

    // Class 3 first and owners first under a slow pacer, with egress owners holding classes
    p = '{
        name: "order",
        cycles: 12000,
        peers: 6,
        class_mask: 15,
        demand_pct: 80,
        top_pct: 3,
        backlog: 200,
        late_pct: 0,
        return_pct: 0,
        plan_pct: 0,
        deaf_pct: 0,
        ready_pct: 90,
        vs_gap_pct: 20,
        free_min: 4,
        free_max: 20,
        full_chunks: 1,
        owner_mode: 1,
        packet_max: 40,
        mid_reset: 0,
        toggle_peer: 0,
        disabled_start: 0
    };
    c = base_cfg();
    c.pacer_rate = RATE_W'(1024);
    c.standing_credit = 3'd2;
    for (int k = 0; k < NUM_CLASSES; k++) c.class_pool[k] = PCHUNK_CNT_W'(ROB_CHUNKS / 4);
    run_phase(p, c);

    // Owner deadlock case: non-owners of every class want more than the pool
    p = '{
        name: "owners",
        cycles: 12000,
        peers: 4,
        class_mask: 7,
        demand_pct: 95,
        top_pct: 100,
        backlog: 800,
        late_pct: 0,
        return_pct: 0,
        plan_pct: 0,
        deaf_pct: 0,
        ready_pct: 70,
        vs_gap_pct: 10,
        free_min: 2,
        free_max: 80,
        full_chunks: 1,
        owner_mode: 1,
        packet_max: 64,
        mid_reset: 0,
        toggle_peer: 0,
        disabled_start: 0
    };
    c = base_cfg();
    c.pacer_rate = RATE_W'(4095);
    run_phase(p, c);
    for (int k = 0; k < 3; k++) begin
      if (packets_done[k] < 4) begin
        $display("ERROR class %0d finished only %0d packets", k, packets_done[k]);
        total_errors++;
      end
    end

    // Pacer rate over a long run, full chunks so nothing is refunded
    p = '{
        name: "pacer",
        cycles: 3000,
        peers: 8,
        class_mask: 7,
        demand_pct: 100,
        top_pct: 100,
        backlog: 800,
        late_pct: 0,
        return_pct: 0,
        plan_pct: 0,
        deaf_pct: 0,
        ready_pct: 100,
        vs_gap_pct: 0,
        free_min: 1,
        free_max: 4,
        full_chunks: 1,
        owner_mode: 0,
        packet_max: 8,
        mid_reset: 0,
        toggle_peer: 0,
        disabled_start: 0
    };
    c = base_cfg();
    c.pacer_rate = RATE_W'(rand_range(64, 400));
    for (int k = 0; k < NUM_CLASSES; k++) c.class_pool[k] = PCHUNK_CNT_W'(ROB_CHUNKS / 4);
    ph = p;
    model = new();
    for (int k = 0; k < 3; k++) packets_done[k] = 0;
    apply_reset();
    model.top_traffic = 1'b0;
    cfg = c;
    model.holdoff_end = reset_cycle + 2 * longint'(cfg.guard_time);
    pick_peers(p.peers);
    traffic_on = 1;
    cfg.enable = 1'b1;
    model.set_cfg(cfg);
    ctrl_step(2 * int'(cfg.guard_time) + p.cycles);
    t0 = cycle;
    a0 = longint'(model.n_alloc);
    ctrl_step(10000);
    check_pacer_rate(cycle - t0, a0);
    traffic_on   = 0;
    ph.ready_pct = 100;
    ctrl_step(int'(cfg.guard_time) + 1000);
    model.final_check(cnt_done, cnt_repeat, cnt_stale);
    finish_phase();

    case_vs_commit();
    case_free_realloc();
    case_clear_race();
    case_grant_loss();
    case_source_cap();
    case_repeat_vs();
    case_cap_sources();
    case_owner_swap();
    case_owner_reserve_zero();
    case_standing_zero();
    case_class3_return();
    case_renew_stalled();
    case_spare_owner();
    case_spare_restart();
    case_peer_guard();
    case_guard_wrap();
    case_disable_held(1);
    case_disable_held(0);
    restart_at_pick_hits = 0;
    for (int offset = -3; offset <= 3; offset++) case_restart_at_pick(offset);
    if (restart_at_pick_hits == 0) begin
      $display("ERROR restart_at_pick never met the pick");
      total_errors++;
    end
    case_standing_write(3, 1);
    case_standing_write(1, 3);

    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
      $fatal(1, "egrant unit test failed");
    end
  end

endmodule
