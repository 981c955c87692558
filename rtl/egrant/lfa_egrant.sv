// Egress credit scheduler. Each cycle at most one context is picked from hungry bitmaps
// (restart standing chunks, then class 3, then the egress packet owners, then round robin)
// and committed in the next cycle by the account stage, where G moves up by one chunk, a free
// physical chunk is placed in rob and a GRANT is queued. A chunk stops counting as held when
// rob reports that E passed it, and its physical chunk returns later with the free. Picks read
// registered headroom flags that already count the one commit in flight, so free chunks, pacer
// tokens and class pools are never overdrawn.

`include "lfa_assert.svh"

module lfa_egrant
  import lfa_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // cfg_t carries the fields of every unit, and egrant reads only its own
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                           cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // VOQ_STATE from lrx, GRANT to ltx
    input  logic                           vs_valid_i,
    output logic                           vs_ready_o,
    input  vs_msg_t                        vs_i,
    output logic                           grant_valid_o,
    input  logic                           grant_ready_i,
    output grant_msg_t                     grant_o,
    // rob
    output logic                           alloc_valid_o,
    output chunk_alloc_t                   alloc_o,
    input  logic                           pass_valid_i,
    input  ctx_t                           pass_ctx_i,
    input  logic                           free_valid_i,
    input  chunk_free_t                    free_i,
    output logic                           edge_valid_o,
    output rob_edge_t                      edge_o,
    output logic                           flush_valid_o,
    output node_t                          flush_src_o,
    input  logic                           flush_done_i,
    output epoch_t       [  NUM_NODES-1:0] peer_epoch_o,
    output logic         [  NUM_NODES-1:0] peer_sync_o,
    input  logic         [NUM_CLASSES-1:0] owner_valid_i,
    input  node_t        [NUM_CLASSES-1:0] owner_node_i,
    output egrant_evt_t                    evt_o
);

  localparam int unsigned HELD_W = PCHUNK_CNT_W;
  localparam class_t TOP = class_t'(NUM_CLASSES - 1);
  localparam int unsigned STANDING_W = $bits(cfg_i.standing_credit);
  // Passed chunks still in the egress queues take up to 8 chunks beyond the pools and the
  // standing credit, so only configurations closer than that to the buffer size keep a spare.
  // The tiny proof build has four chunks and keeps one spare beyond two to exercise the flag.
  localparam int unsigned SPARE_CHUNKS = (ROB_CHUNKS >= 32) ? 12 : 1;
  localparam int unsigned SPARE_SLACK = (ROB_CHUNKS >= 32) ? 8 : 2;
  localparam int unsigned BUDGET_W = PCHUNK_CNT_W + 4;

  typedef logic [HELD_W-1:0] held_t;

  // Context bitmaps
  logic [NUM_CTX-1:0] hungry_q;
  logic [NUM_CTX-1:0] sent_known_q;
  logic [NUM_CTX-1:0] grant_known;
  logic [NUM_NODES-1:0][STANDING_W-1:0] held3;
  logic [NUM_NODES-1:0] standing_full;
  logic [NUM_NODES-1:0][STANDING_W-1:0] standing_held;

  // Class holdings, with class 3 counted only beyond standing credit
  held_t [2:0] class_held_q;
  held_t top_extra_q;

  // Registered inputs
  logic ready_q;
  logic free_valid_q;
  chunk_free_t free_q;
  logic pass_valid_q;
  ctx_t pass_ctx_q;
  logic [NUM_CLASSES-1:0] owner_valid_q;
  node_t [NUM_CLASSES-1:0] owner_node_q;
  logic [NUM_CLASSES-1:0] owner_changed_q;

  // Per peer
  logic [NUM_NODES-1:0] node_en;
  logic [NUM_NODES-1:0] node_live;
  logic [NUM_NODES-1:0] node_wait;
  logic [NUM_NODES-1:0] node_ok;
  logic [NUM_NODES-1:0] standing;
  logic [NUM_NODES-1:0] capped;
  logic cap_active;

  // VOQ_STATE pipeline
  logic vs_accept;
  logic vs1_valid;
  // The restart sequencer takes some fields and the bound checker the rest
  // verilator lint_off UNUSEDSIGNAL
  vs_msg_t vs1_q;
  // verilator lint_on UNUSEDSIGNAL
  ctx_t vs1_ctx;
  logic vs_update;
  seq_t sent_new;
  seq_t demand_new;
  logic vs_hungry;
  logic vs_wr_valid;
  ctx_t vs_wr_ctx;
  seq_t vs_wr_demand;

  // Account stage writes
  logic acct_we;
  ctx_t acct_ctx;
  chunk_no_t acct_edge;
  held_t acct_held;
  logic acct_wr_valid;
  ctx_t acct_wr_ctx;
  chunk_no_t acct_wr_edge;
  held_t acct_wr_held;
  held_t acct_held_old;
  held_t [NUM_CLASSES-1:0] owner_held;
  logic [NUM_CLASSES-1:0] owner_fresh;
  logic [NUM_CLASSES-1:0] owner_need;

  // Pick stage
  logic free_ok;
  logic spare_free;
  logic spare_ok;
  logic [NODE_W:0] enabled_q;
  logic [BUDGET_W-1:0] pool_sum_q;
  logic spare_on_q;
  logic tokens_low_ok;
  logic tokens_top_ok;
  // Pick state, named for the bound formal checkers
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] class_one_q;
  logic [2:0] class_two_q;
  logic [NUM_NODES-1:0] top_req;
  logic [NUM_CTX-1:0] other_req;
  logic top_valid;
  logic owner_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic inject_valid;
  node_t inject_node;
  logic take_inject;
  logic pick_valid;
  ctx_t pick_ctx;

  // Commit stage
  logic commit_valid_q;
  logic commit_inject_q;
  ctx_t commit_ctx_q;
  node_t commit_node;
  class_t commit_class;
  chunk_no_t commit_edge;
  held_t commit_held_old;
  logic commit_hungry;
  pchunk_t commit_pchunk;
  held_t pass_held_before;
  class_t pass_class;
  node_t pass_node;

  // Restart and queue
  logic clear_valid;
  node_t clear_node;
  logic [NUM_NODES-1:0] ack_set;
  logic [NUM_NODES-1:0] restart_set;
  logic restart_done;
  logic restart_repeat;
  logic stale_vs;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q         <= 1'b0;
      free_valid_q    <= 1'b0;
      pass_valid_q    <= 1'b0;
      pass_ctx_q      <= '0;
      owner_valid_q   <= '0;
      owner_node_q    <= '0;
      owner_changed_q <= '0;
    end else begin
      ready_q      <= 1'b1;
      free_valid_q <= free_valid_i;
      pass_valid_q <= pass_valid_i;
      if (pass_valid_i) begin
        pass_ctx_q <= pass_ctx_i;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        owner_valid_q[c] <= owner_valid_i[c];
        owner_node_q[c] <= owner_node_i[c];
        owner_changed_q[c] <= (owner_valid_i[c] != owner_valid_q[c]) ||
            (owner_valid_i[c] && owner_node_i[c] != owner_node_q[c]);
      end
    end
  end

  // Freed chunk, clocked only when one arrives
  logic free_clk;

  lfa_clk_gate u_free_gate (
      .clk_i    (clk_i),
      .en_i     (free_valid_i || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (free_clk)
  );

  always_ff @(posedge free_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (free_valid_i) begin
      free_q <= free_i;
    end
  end

  // ---------------------------------------------------------------------------
  // VOQ_STATE pipeline
  // ---------------------------------------------------------------------------

  assign vs_ready_o = ready_q;
  assign vs_accept  = vs_valid_i && vs_ready_o;

  lfa_egrant_vs u_vs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vs_accept_i    (vs_accept),
      .vs_i           (vs_i),
      .vs1_valid_o    (vs1_valid),
      .vs1_o          (vs1_q),
      .vs1_ctx_o      (vs1_ctx),
      .vs_update_i    (vs_update),
      .sent_known_i   (sent_known_q),
      .grant_known_i  (grant_known),
      .acct_we_i      (acct_we),
      .acct_ctx_i     (acct_ctx),
      .acct_edge_i    (acct_edge),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_ctx_i  (acct_wr_ctx),
      .acct_wr_edge_i (acct_wr_edge),
      .demand_new_o   (demand_new),
      .sent_new_o     (sent_new),
      .hungry_o       (vs_hungry),
      .vs_wr_valid_o  (vs_wr_valid),
      .vs_wr_ctx_o    (vs_wr_ctx),
      .vs_wr_demand_o (vs_wr_demand),
      .edge_valid_o   (edge_valid_o),
      .edge_o         (edge_o)
  );

  // ---------------------------------------------------------------------------
  // Restart and peer state
  // ---------------------------------------------------------------------------

  lfa_egrant_restart u_restart (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable),
      .peer_mask_i     (cfg_i.peer_mask),
      .drain_time_i    (cfg_i.drain_time),
      .guard_time_i    (cfg_i.guard_time),
      .resync_period_i (cfg_i.resync_period),
      .standing_i      (cfg_i.standing_credit),
      .vs_valid_i      (vs1_valid),
      .vs_node_i       (vs1_q.peer),
      .vs_epoch_i      (vs1_q.epoch),
      .vs_restart_i    (vs1_q.restart),
      .vs_guard_i      (vs_guard(vs1_q)),
      .vs_update_o     (vs_update),
      .node_en_o       (node_en),
      .node_live_o     (node_live),
      .node_wait_o     (node_wait),
      .peer_epoch_o    (peer_epoch_o),
      .peer_sync_o     (peer_sync_o),
      .flush_valid_o   (flush_valid_o),
      .flush_src_o     (flush_src_o),
      .flush_done_i    (flush_done_i),
      .inject_valid_o  (inject_valid),
      .inject_node_o   (inject_node),
      .inject_take_i   (take_inject),
      .inject_hold_i   (!spare_ok),
      .clear_valid_o   (clear_valid),
      .clear_node_o    (clear_node),
      .ack_set_o       (ack_set),
      .restart_set_o   (restart_set),
      .restart_done_o  (restart_done),
      .restart_repeat_o(restart_repeat),
      .stale_vs_o      (stale_vs)
  );

  // ---------------------------------------------------------------------------
  // Headroom flags
  // ---------------------------------------------------------------------------

  lfa_egrant_pool #(
      .SPARE(SPARE_CHUNKS)
  ) u_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (commit_valid_q),
      .pchunk_o    (commit_pchunk),
      .put_i       (free_valid_q),
      .put_pchunk_i(free_q.pchunk),
      .ok_o        (free_ok),
      .spare_ok_o  (spare_free)
  );

  // Chunks promised by the configuration, two stages from the static registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q  <= '0;
      pool_sum_q <= '0;
      spare_on_q <= 1'b0;
    end else begin
      logic [BUDGET_W-1:0] budget;
      enabled_q <= cfg_i.enable ? (NODE_W + 1)'($countones(cfg_i.peer_mask)) : '0;
      pool_sum_q <= BUDGET_W'(cfg_i.class_pool[0]) + BUDGET_W'(cfg_i.class_pool[1]) +
          BUDGET_W'(cfg_i.class_pool[2]) + BUDGET_W'(cfg_i.class_pool[3]);
      budget = pool_sum_q + BUDGET_W'(cfg_i.standing_credit) * BUDGET_W'(enabled_q);
      spare_on_q <= 32'(budget) + SPARE_SLACK > ROB_CHUNKS;
    end
  end

  assign spare_ok = spare_free || !spare_on_q;

  lfa_egrant_pacer u_pacer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rate_i        (cfg_i.pacer_rate),
      .take_i        (commit_valid_q && !commit_inject_q),
      .take_forced_i (commit_valid_q && commit_inject_q),
      .refund_valid_i(free_valid_q),
      .used_bytes_i  (free_q.used_bytes),
      .ok_low_o      (tokens_low_ok),
      .ok_top_o      (tokens_top_ok)
  );

  // ---------------------------------------------------------------------------
  // Source cap
  // ---------------------------------------------------------------------------

  assign cap_active = (cfg_i.source_cap >= timer_t'(2));

  lfa_egrant_cap u_cap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .source_cap_i (cfg_i.source_cap),
      .commit_i     (commit_valid_q && !commit_inject_q),
      .commit_node_i(commit_node),
      .capped_o     (capped)
  );

  always_comb begin
    for (int n = 0; n < NUM_NODES; n++) begin
      node_ok[n] = node_live[n] && !capped[n] &&
          !(cap_active && commit_valid_q && commit_node == node_t'(n));
      standing[n] = held3[n] < cfg_i.standing_credit;
    end
  end

  // Owners that hold no chunk, so their next cell has no credit
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      owner_need[c] = owner_fresh[c] && owner_held[c] == '0;
    end
    owner_need[TOP] = owner_valid_q[TOP] && held3[owner_node_q[TOP]] == '0;
  end

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------

  lfa_egrant_pick u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .class_pool_i   (cfg_i.class_pool),
      .owner_reserve_i(cfg_i.owner_reserve),
      .standing_zero_i(cfg_i.standing_credit == '0),
      .class_held_i   (class_held_q),
      .top_extra_i    (top_extra_q),
      .owner_valid_i  (owner_valid_q),
      .owner_node_i   (owner_node_q),
      .owner_changed_i(owner_changed_q),
      .owner_held_i   (owner_held),
      .owner_need_i   (owner_need),
      .commit_valid_i (commit_valid_q),
      .commit_ctx_i   (commit_ctx_q),
      .commit_class_i (commit_class),
      .hungry_i       (hungry_q),
      .node_ok_i      (node_ok),
      .standing_i     (standing),
      .renew_i        (standing_full),
      .tokens_low_ok_i(tokens_low_ok),
      .tokens_top_ok_i(tokens_top_ok),
      .free_ok_i      (free_ok),
      .spare_ok_i     (spare_ok),
      .hold_i         (pass_valid_i),
      .inject_valid_i (inject_valid),
      .inject_node_i  (inject_node),
      .pick_valid_o   (pick_valid),
      .pick_ctx_o     (pick_ctx),
      .take_inject_o  (take_inject),
      .top_req_o      (top_req),
      .other_req_o    (other_req),
      .top_valid_o    (top_valid),
      .owner_valid_o  (owner_valid),
      .class_one_o    (class_one_q),
      .class_two_o    (class_two_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q  <= 1'b0;
      commit_inject_q <= 1'b0;
      commit_ctx_q    <= '0;
    end else begin
      commit_valid_q  <= pick_valid;
      commit_inject_q <= take_inject;
      if (pick_valid) begin
        commit_ctx_q <= pick_ctx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  assign commit_node = voq_node(commit_ctx_q);
  assign commit_class = voq_class(commit_ctx_q);
  assign commit_held_old = acct_held_old;
  assign pass_held_before = acct_held_old;
  assign pass_class = voq_class(pass_ctx_q);
  assign pass_node = voq_node(pass_ctx_q);

  lfa_egrant_account #(
      .STANDING_W(STANDING_W)
  ) u_account (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pick_valid_i   (pick_valid),
      .pick_ctx_i     (pick_ctx),
      .pass_read_i    (pass_valid_i),
      .pass_read_ctx_i(pass_ctx_i),
      .commit_valid_i (commit_valid_q),
      .commit_ctx_i   (commit_ctx_q),
      .pass_valid_i   (pass_valid_q),
      .pass_ctx_i     (pass_ctx_q),
      .vs_update_i    (vs_update),
      .vs_ctx_i       (vs1_ctx),
      .vs_demand_i    (demand_new),
      .vs_wr_valid_i  (vs_wr_valid),
      .vs_wr_ctx_i    (vs_wr_ctx),
      .vs_wr_demand_i (vs_wr_demand),
      .sent_known_i   (sent_known_q),
      .clear_valid_i  (clear_valid),
      .clear_node_i   (clear_node),
      .standing_i     (cfg_i.standing_credit),
      .acct_we_o      (acct_we),
      .acct_ctx_o     (acct_ctx),
      .acct_edge_o    (acct_edge),
      .acct_held_o    (acct_held),
      .acct_wr_valid_o(acct_wr_valid),
      .acct_wr_ctx_o  (acct_wr_ctx),
      .acct_wr_edge_o (acct_wr_edge),
      .acct_wr_held_o (acct_wr_held),
      .grant_known_o  (grant_known),
      .edge_old_o     (commit_edge),
      .held_old_o     (acct_held_old),
      .commit_hungry_o(commit_hungry),
      .held3_o        (held3),
      .standing_full_o(standing_full),
      .standing_held_o(standing_held)
  );

  lfa_egrant_owner u_owner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .owner_valid_i  (owner_valid_q),
      .owner_node_i   (owner_node_q),
      .owner_changed_i(owner_changed_q),
      .grant_known_i  (grant_known),
      .acct_we_i      (acct_we),
      .acct_ctx_i     (acct_ctx),
      .acct_held_i    (acct_held),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_ctx_i  (acct_wr_ctx),
      .acct_wr_held_i (acct_wr_held),
      .owner_held_o   (owner_held),
      .owner_fresh_o  (owner_fresh)
  );

  // Allocation to rob, clocked only with a commit
  logic alloc_clk;

  lfa_clk_gate u_alloc_gate (
      .clk_i    (clk_i),
      .en_i     (commit_valid_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (alloc_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_o <= 1'b0;
    end else begin
      alloc_valid_o <= commit_valid_q;
    end
  end

  always_ff @(posedge alloc_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_o <= '0;
    end else if (commit_valid_q) begin
      alloc_o.ctx      <= commit_ctx_q;
      alloc_o.chunk_no <= commit_edge;
      alloc_o.pchunk   <= commit_pchunk;
    end
  end

  // Context bitmaps
  logic [NUM_CTX-1:0] hungry_d;
  logic [NUM_CTX-1:0] sent_known_d;
  logic map_en;
  logic map_clk;

  always_comb begin
    hungry_d = hungry_q;
    sent_known_d = sent_known_q;
    if (commit_valid_q) begin
      hungry_d[commit_ctx_q] = commit_hungry;
    end

    if (vs_update) begin
      hungry_d[vs1_ctx] = vs_hungry;
      sent_known_d[vs1_ctx] = 1'b1;
    end

    if (clear_valid) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hungry_d[voq_of(clear_node, class_t'(c))] = 1'b0;
        sent_known_d[voq_of(clear_node, class_t'(c))] = 1'b0;
      end
    end
  end

  assign map_en = commit_valid_q || vs_update || clear_valid || !rst_ni;

  lfa_clk_gate u_map_gate (
      .clk_i    (clk_i),
      .en_i     (map_en),
      .test_en_i(1'b0),
      .gclk_o   (map_clk)
  );

  always_ff @(posedge map_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hungry_q     <= '0;
      sent_known_q <= '0;
    end else begin
      hungry_q     <= hungry_d;
      sent_known_q <= sent_known_d;
    end
  end

  // Class counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_held_q <= '0;
      top_extra_q  <= '0;
    end else begin
      held_t top_extra;
      top_extra = top_extra_q;
      for (int c = 0; c < 3; c++) begin
        class_held_q[c] <= class_held_q[c] +
            held_t'(commit_valid_q && commit_class == class_t'(c)) -
            held_t'(pass_valid_q && pass_class == class_t'(c));
      end
      if (pass_valid_q && pass_class == TOP &&
          pass_held_before > held_t'(standing_held[pass_node])) begin
        top_extra = top_extra - 1'b1;
      end
      if (commit_valid_q && commit_class == TOP &&
          commit_held_old >= held_t'(standing_held[commit_node])) begin
        top_extra = top_extra + 1'b1;
      end
      top_extra_q <= top_extra;
    end
  end

  // ---------------------------------------------------------------------------
  // GRANT queue and events
  // ---------------------------------------------------------------------------

  lfa_egrant_queue u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (cfg_i.enable),
      .peer_mask_i    (cfg_i.peer_mask),
      .guard_time_i   (cfg_i.guard_time),
      .standing_i     (cfg_i.standing_credit),
      .node_en_i      (node_en),
      .node_live_i    (node_live),
      .node_wait_i    (node_wait),
      .epoch_i        (peer_epoch_o),
      .answer_valid_i (vs_update),
      .answer_ctx_i   (vs1_ctx),
      .answer_sent_i  (sent_new),
      .sent_known_i   (sent_known_q),
      .commit_valid_i (commit_valid_q && !commit_inject_q),
      .commit_ctx_i   (commit_ctx_q),
      .ack_set_i      (ack_set),
      .restart_set_i  (restart_set),
      .grant_known_i  (grant_known),
      .acct_we_i      (acct_we),
      .acct_ctx_i     (acct_ctx),
      .acct_edge_i    (acct_edge),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_ctx_i  (acct_wr_ctx),
      .acct_wr_edge_i (acct_wr_edge),
      .grant_valid_o  (grant_valid_o),
      .grant_ready_i  (grant_ready_i),
      .grant_o        (grant_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o.restart_done   <= restart_done;
      evt_o.restart_repeat <= restart_repeat;
      evt_o.stale_vs       <= stale_vs;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic commit_reason;
  logic clear_clash;
  int unsigned held_total;

  assign commit_reason = commit_inject_q || hungry_q[commit_ctx_q] ||
      (commit_class == TOP && commit_held_old < held_t'(cfg_i.standing_credit));
  assign clear_clash = (commit_valid_q && commit_node == clear_node) || (free_valid_q && voq_node(
      free_q.ctx
  ) == clear_node) || (pass_valid_q && voq_node(
      pass_ctx_q
  ) == clear_node) || (vs_update && vs1_q.peer == clear_node);
  assign held_total = 32'(class_held_q[0]) + 32'(class_held_q[1]) + 32'(class_held_q[2]) +
      32'(top_extra_q);
`endif

  // Lint counts the disable-iff term of an assertion as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `LFA_ASSERT(a_map_gate, !map_en |-> (hungry_d == hungry_q) && (sent_known_d == sent_known_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_eg_pass_held, pass_valid_q |-> pass_held_before != '0, clk_i, rst_ni)
  `LFA_ASSERT(a_eg_commit_reason, commit_valid_q |-> commit_reason, clk_i, rst_ni)
  `LFA_ASSERT(a_eg_pick_live, (pick_valid && !take_inject) |-> node_live[voq_node(pick_ctx)],
              clk_i, rst_ni)
  `LFA_ASSERT(a_eg_clear_quiet, clear_valid |-> !clear_clash, clk_i, rst_ni)
  `LFA_ASSERT(
      a_eg_vs_commit_agree,
      (vs_update && commit_valid_q && vs1_ctx == commit_ctx_q) |-> vs_hungry == commit_hungry,
      clk_i, rst_ni)
  `LFA_ASSERT(a_eg_held_total, held_total <= ROB_CHUNKS, clk_i, rst_ni)
  `LFA_ASSERT(a_eg_pass_class_held,
              (pass_valid_q && pass_class != TOP) |-> class_held_q[pass_class[1:0]] != '0, clk_i,
              rst_ni)
  `LFA_ASSERT_KNOWN(a_eg_alloc_known, alloc_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_eg_edge_known, edge_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_eg_free_known, free_valid_i, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_eg_pass_known, pass_valid_i, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_eg_vs_known, vs_valid_i, clk_i, rst_ni)
  `LFA_ASSERT(a_eg_alloc_payload_known, alloc_valid_o |-> !$isunknown(alloc_o), clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET
  `LFA_COVER(c_eg_vs_meets_commit, vs_update && commit_valid_q && vs1_ctx == commit_ctx_q, clk_i,
             rst_ni)

endmodule
