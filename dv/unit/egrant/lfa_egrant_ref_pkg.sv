// Reference model of egress grant scheduling and the destination side of restart

package lfa_egrant_ref_pkg;
  import lfa_pkg::*;

  typedef enum int {
    PS_OFF,
    PS_UNSYNC,
    PS_REQ,
    PS_FLUSHED,
    PS_SYNC
  } peer_state_e;

  // Pacer bounds, in bytes
  localparam longint PACER_DEBT = 4 * CHUNK_BYTES;
  localparam longint PACER_DEPTH = 4 * CHUNK_BYTES;
  // Cycles a context may stay eligible behind a lower tier before it counts as passed over
  localparam longint PASS_OVER = 10;
  localparam longint ANSWER_TIMEOUT = 4000;
  // Free chunks that every grant but a standing renewal and an owner's next chunk leaves, while
  // the pools and the standing credit come closer than SPARE_SLACK to the buffer size
  localparam int SPARE_CHUNKS = 12;
  localparam int SPARE_SLACK = 8;

  typedef struct packed {
    logic [NUM_CLASSES-1:0]  valid;
    node_t [NUM_CLASSES-1:0] node;
  } owner_snap_t;

  class egrant_ref;
    cfg_t cfg;
    longint cycle;
    int errors;
    int max_errors = 20;

    // Peers
    peer_state_e pstate[NUM_NODES];
    epoch_t epoch[NUM_NODES];
    // The spare rule was on at some point of the restart, so its standing chunks may wait
    bit restart_tight[NUM_NODES];
    longint ack_cycle[NUM_NODES];
    int repeat_due[NUM_NODES];
    bit restart_due[NUM_NODES];
    bit drop_due[NUM_NODES];
    // The flush taken for the restart may have been the disable flush, so the restart's own
    // flush can still follow
    bit flush_again[NUM_NODES];
    longint off_cycle[NUM_NODES];
    longint restart_due_cycle[NUM_NODES];
    longint last_restart_grant[NUM_NODES];
    longint last_node_alloc[NUM_NODES];
    epoch_t request_epoch[NUM_NODES];
    longint request_cycle[NUM_NODES];
    chunk_no_t repeat_min[NUM_NODES];
    longint holdoff_end;

    // Contexts
    chunk_no_t gedge[NUM_CTX];
    seq_t demand[NUM_CTX];
    int held[NUM_CTX];
    // The context has held STANDING chunks since the restart, so a standing grant renews. The
    // model sees a pass a few cycles before the design's record does, so the spare check takes
    // the full mark also when a recent pass may hide it.
    bit standing_full[NUM_CTX];
    bit standing_full_late[NUM_CTX];
    // STANDING when the context took its first held chunk. Its chunks beyond the standing
    // credit are counted against this value, also after software rewrites the register.
    int standing_at[NUM_CTX];
    longint last_pass[NUM_CTX];
    bit answer_due[NUM_CTX];
    chunk_no_t answer_min[NUM_CTX];
    longint answer_cycle[NUM_CTX];
    chunk_no_t last_sent_edge[NUM_CTX];
    longint last_ctx_alloc[NUM_CTX];
    longint eligible_since[NUM_CTX];

    // Egress buffer
    bit out[ROB_CHUNKS];
    int outstanding;

    int class_count[NUM_CLASSES];
    int top_extra_count;

    // Owners seen at the port, newest first
    owner_snap_t owner_hist[$];

    // Pacer replica in sixteenths of a byte, stepped one cycle behind the design
    bit top_traffic;
    longint pacer_start;
    longint net_bytes;
    longint tokens;
    longint refund_line[$];
    longint refund_now;
    longint take_now;
    bit take_forced;

    // Expected event counts
    int exp_done;
    int exp_repeat;
    int exp_stale;
    int exp_stale_open;

    // Coverage of the checks themselves
    int n_alloc;
    int n_demand_grants;
    int n_standing_grants;
    int n_restart_allocs;
    int n_top_checks;
    int n_top_waiting;
    int n_owner_waiting;
    int n_owner_checks;
    int n_other_checks;
    int n_top_other_checks;
    int n_spare_checks;
    int n_owner_next;
    int n_short_acks;
    int n_standing_late;
    // The design sees a configuration change two cycles late
    bit [3:0] spare_hist;
    int n_answers;
    int n_acks;
    int n_repeats;
    int n_restart_grants;
    int n_stale;
    int n_drops;
    int n_epoch_skips;
    int n_repeat_moved;
    int n_holdoff_ignored;
    int n_guard_renewed;
    int n_peer_window;
    int n_epoch_new;
    longint first_ack_cycle[NUM_NODES];

    function new();
      reset(0);
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_errors) begin
        $display("%0d ERROR %s", cycle, msg);
      end
    endfunction

    function void reset(longint now);
      cycle = now;
      holdoff_end = now;
      for (int n = 0; n < NUM_NODES; n++) begin
        pstate[n] = PS_OFF;
        epoch[n] = '0;
        ack_cycle[n] = -1000000;
        repeat_due[n] = 0;
        restart_due[n] = 0;
        drop_due[n] = 0;
        flush_again[n] = 0;
        off_cycle[n] = -1000000;
        last_restart_grant[n] = now;
        last_node_alloc[n] = -1000000;
        request_epoch[n] = '0;
        request_cycle[n] = -1000000;
        repeat_min[n] = '0;
        first_ack_cycle[n] = -1000000;
        restart_tight[n] = 0;
      end
      for (int i = 0; i < NUM_CTX; i++) begin
        gedge[i] = '0;
        demand[i] = '0;
        held[i] = 0;
        standing_full[i] = 0;
        standing_full_late[i] = 0;
        standing_at[i] = 0;
        last_pass[i] = -1000000;
        answer_due[i] = 0;
        last_sent_edge[i] = '0;
        last_ctx_alloc[i] = now;
        eligible_since[i] = now;
      end
      for (int p = 0; p < ROB_CHUNKS; p++) out[p] = 0;
      outstanding = 0;
      owner_hist.delete();
      for (int c = 0; c < NUM_CLASSES; c++) class_count[c] = 0;
      top_extra_count = 0;
      pacer_start = now;
      net_bytes = 0;
      tokens = 0;
      refund_line.delete();
      refund_now = 0;
      take_now = 0;
      take_forced = 0;
      exp_done = 0;
      exp_repeat = 0;
      exp_stale = 0;
      exp_stale_open = 0;
    endfunction

    function automatic bit enabled(node_t n);
      return cfg.enable && cfg.peer_mask[n];
    endfunction

    function automatic int class_held(int c);
      return class_count[c];
    endfunction

    function automatic int top_extra();
      return top_extra_count;
    endfunction

    // Owner of class c over cycles [now - newest, now - oldest], or -1 when it moved
    function automatic int stable_owner(int c, int newest, int oldest);
      int owner = -2;
      if (owner_hist.size() <= oldest) return -1;
      for (int k = newest; k <= oldest; k++) begin
        int o = owner_hist[k].valid[c] ? int'(owner_hist[k].node[c]) : -3;
        if (owner == -2) owner = o;
        else if (owner != o) return -1;
      end
      return owner;
    endfunction

    // Enable edges of the peer mask
    function void set_cfg(cfg_t new_cfg);
      for (int n = 0; n < NUM_NODES; n++) begin
        bit was = cfg.enable && cfg.peer_mask[n];
        bit now_en = new_cfg.enable && new_cfg.peer_mask[n];
        if (now_en && !was) begin
          pstate[n] = PS_UNSYNC;
          last_restart_grant[n] = cycle;
        end else if (!now_en) begin
          // Disabling a synchronised peer flushes its contexts once
          if (was) begin
            drop_due[n]  = 1;
            off_cycle[n] = cycle;
          end
          pstate[n] = PS_OFF;
          flush_again[n] = 0;
          restart_due[n] = 0;
          repeat_due[n] = 0;
          for (int c = 0; c < NUM_CLASSES; c++) answer_due[voq_of(node_t'(n), class_t'(c))] = 0;
        end
      end
      cfg = new_cfg;
      live_nodes.delete();
      for (int n = 0; n < NUM_NODES; n++) begin
        if (new_cfg.peer_mask[n]) live_nodes.push_back(n);
      end
    endfunction

    // VOQ_STATE handed to the design in this cycle
    function void on_vs(vs_msg_t vs);
      node_t n = vs.peer;
      ctx_t  ctx = voq_of(vs.peer, vs.cls);
      if (!enabled(n)) return;

      // Every VOQ_STATE is ignored until twice the guard time after reset
      if (cycle < holdoff_end) begin
        n_holdoff_ignored++;
        return;
      end

      if (vs.restart) begin
        // The window is the smaller of our guard time and the source's, and a RESTART with
        // our current epoch is always new
        longint window = longint'(guard_window(cfg.guard_time, vs_guard(vs)));
        bit repeat_epoch = vs.epoch != epoch[n];
        if (pstate[n] == PS_REQ || pstate[n] == PS_FLUSHED) return;
        if (pstate[n] == PS_SYNC && repeat_epoch && cycle - ack_cycle[n] < window + 100 &&
            cycle - ack_cycle[n] >= window - 100) begin
          error($sformatf("stimulus: RESTART from %0d at the guard boundary", n));
        end
        if (vs.sent != '0) error($sformatf("stimulus: RESTART from %0d with sent edge", n));
        if (window < longint'(cfg.guard_time)) n_peer_window++;
        // A repeat is answered with the current class 3 edge and restarts the guard
        if (pstate[n] == PS_SYNC && repeat_epoch && cycle - ack_cycle[n] < window) begin
          repeat_due[n]++;
          exp_repeat++;
          n_repeats++;
          if (cycle - first_ack_cycle[n] >= window + 100) n_guard_renewed++;
          ack_cycle[n]  = cycle;
          repeat_min[n] = gedge[voq_of(n, class_t'(3))];
          if (repeat_min[n] != chunk_no_t'(cfg.standing_credit)) n_repeat_moved++;
          return;
        end
        if (pstate[n] == PS_SYNC && cycle - ack_cycle[n] < window) n_epoch_new++;
        request_epoch[n] = vs.epoch;
        request_cycle[n] = cycle;
        pstate[n] = PS_REQ;
        restart_due[n] = 0;
        for (int c = 0; c < NUM_CLASSES; c++) answer_due[voq_of(n, class_t'(c))] = 0;
        return;
      end
      case (pstate[n])
        PS_SYNC: begin
          if (vs.epoch != epoch[n]) begin
            exp_stale++;
            n_stale++;
          end else begin
            if (seq_lt(demand[ctx], vs.demand)) demand[ctx] = vs.demand;
            if (!answer_due[ctx]) begin
              answer_due[ctx]   = 1;
              answer_cycle[ctx] = cycle;
            end
            answer_min[ctx] = gedge[ctx];
          end
        end
        PS_REQ: begin
          // Draining: ignored
        end
        PS_FLUSHED: begin
          // Draining and ignored, or answered already and then stale
          exp_stale_open++;
        end
        default: begin
          // Not synchronised, restarting or not: ask for a restart
          if (!restart_due[n]) begin
            restart_due[n] = 1;
            restart_due_cycle[n] = cycle;
          end
        end
      endcase
    endfunction

    // Chunk placed in rob in this cycle
    function void on_alloc(chunk_alloc_t a);
      ctx_t ctx = a.ctx;
      node_t n = voq_node(a.ctx);
      int c = int'(voq_class(a.ctx));
      int standing = int'(cfg.standing_credit);
      bit is_restart = (pstate[n] == PS_FLUSHED);
      bit renewal = c == 3 && held[ctx] < standing && standing_full_late[ctx];
      // A pick made just before the peer was disabled still lands
      bit just_off = (pstate[n] == PS_OFF && cycle - off_cycle[n] <= 4);
      n_alloc++;
      if (held[ctx] == 0) standing_at[ctx] = standing;
      if (!enabled(n) && !just_off) error($sformatf("alloc to disabled peer %0d", n));
      if (out[a.pchunk]) error($sformatf("pchunk %0d placed twice", a.pchunk));
      if (a.chunk_no != gedge[ctx]) begin
        error($sformatf("ctx %0d chunk %0d placed, expected %0d", ctx, a.chunk_no, gedge[ctx]));
      end

      // Reason for the grant
      if (is_restart) begin
        n_restart_allocs++;
        take_forced = 1;
        if (c != 3 || int'(a.chunk_no) >= standing) begin
          error($sformatf("restart of %0d placed ctx %0d chunk %0d", n, ctx, a.chunk_no));
        end
      end else begin
        // A pick made before a RESTART was seen may still land
        if (pstate[n] != PS_SYNC && pstate[n] != PS_REQ && !just_off) begin
          error($sformatf("alloc to unsynchronised peer %0d", n));
        end
        if (c == 3 && held[ctx] < standing) begin
          n_standing_grants++;
          if (!standing_full[ctx]) n_standing_late++;
        end else if (seq_lt({gedge[ctx], 2'b00}, demand[ctx])) begin
          n_demand_grants++;
        end else begin
          error($sformatf(
                "ctx %0d granted chunk %0d without demand (demand %0d held %0d)",
                ctx,
                a.chunk_no,
                demand[ctx],
                held[ctx]
                ));
        end
        if (cfg.source_cap > 1 && cycle - last_node_alloc[n] < longint'(cfg.source_cap)) begin
          error($sformatf(
                "peer %0d granted %0d cycles after the last grant", n, cycle - last_node_alloc[n]));
        end
        last_node_alloc[n] = cycle;
        net_bytes += longint'(CHUNK_BYTES);
        take_now = (c == 3) ? 2 : 1;
        check_order(ctx);
      end

      // Pools, counted before this chunk. While a class has an owner, the other contexts
      // leave it at least one chunk of the pool, and class 3 needs that only without standing
      // credit.
      if (c < 3) begin
        int owner = stable_owner(c, 2, 6);
        if (class_held(c) + 1 > int'(cfg.class_pool[c])) begin
          error($sformatf("class %0d holds %0d chunks over its pool", c, class_held(c) + 1));
        end
        if (owner != -1 && owner != int'(n)) begin
          int others = class_held(
              c
          ) - ((owner >= 0) ? held[voq_of(
              node_t'(owner), class_t'(c)
          )] : 0);
          int reserve = int'(cfg.owner_reserve);
          if (owner >= 0 && reserve == 0) reserve = 1;
          n_other_checks++;
          if (others + 1 > int'(cfg.class_pool[c]) - reserve) begin
            error($sformatf("non-owners of class %0d hold %0d chunks", c, others + 1));
          end
        end
      end else if (!is_restart && held[ctx] >= standing_at[ctx]) begin
        int owner = stable_owner(3, 2, 6);
        if (top_extra() + 1 > int'(cfg.class_pool[3])) begin
          error($sformatf("class 3 holds %0d chunks beyond standing credit", top_extra() + 1));
        end
        if (standing == 0 && owner >= 0 && owner != int'(n)) begin
          int others = top_extra() - held[voq_of(node_t'(owner), class_t'(3))];
          n_top_other_checks++;
          if (others + 1 > int'(cfg.class_pool[3]) - 1) begin
            error($sformatf("non-owners of class 3 hold %0d chunks", others + 1));
          end
        end
      end

      // Spare free chunks, left by every grant but a standing renewal and the next chunk of an
      // owner that holds none, the standing chunks of a restart included. Frees reach the model
      // before the design, so the model's count is never the higher.
      if (recent_owner(ctx)) begin
        if (held[ctx] == 0) n_owner_next++;
      end else if (&spare_hist && !renewal) begin
        n_spare_checks++;
        if (outstanding + 1 > ROB_CHUNKS - SPARE_CHUNKS) begin
          error($sformatf("ctx %0d granted with %0d chunks out, into the spare", ctx, outstanding));
        end
      end

      if (c == 3 && held[ctx] >= standing_at[ctx]) top_extra_count++;
      class_count[c]++;
      out[a.pchunk] = 1;
      outstanding++;
      if (outstanding > ROB_CHUNKS) error("more chunks out than the egress buffer holds");
      held[ctx]++;
      gedge[ctx] = gedge[ctx] + 1'b1;
      if (c == 3 && held[ctx] >= standing) standing_full[ctx] = 1;
      if (c == 3 && (held[ctx] >= standing || (held[ctx] + 1 >= standing &&
                                                cycle - last_pass[ctx] <= 8))) begin
        standing_full_late[ctx] = 1;
      end
      last_ctx_alloc[ctx] = cycle;
    endfunction

    function automatic bit spare_on();
      int budget = 0;
      for (int k = 0; k < NUM_CLASSES; k++) budget += int'(cfg.class_pool[k]);
      for (int n = 0; n < NUM_NODES; n++) begin
        if (enabled(node_t'(n))) budget += int'(cfg.standing_credit);
      end
      return budget + SPARE_SLACK > ROB_CHUNKS;
    endfunction

    // Owner of its class in any of the last few cycles
    function automatic bit recent_owner(ctx_t ctx);
      int c = int'(voq_class(ctx));
      for (int k = 0; k < 8 && k < owner_hist.size(); k++) begin
        if (owner_hist[k].valid[c] && owner_hist[k].node[c] == voq_node(ctx)) return 1;
      end
      return 0;
    endfunction

    // Was a class-3 context or an owner passed over by this grant?
    function void check_order(ctx_t granted);
      int c = int'(voq_class(granted));
      if (cfg.source_cap > 1) return;
      if (c != 3) begin
        bit granted_owner = 0;
        for (int k = 0; k <= int'(PASS_OVER) + 4 && k < owner_hist.size(); k++) begin
          if (owner_hist[k].valid[c] && owner_hist[k].node[c] == voq_node(granted)) begin
            granted_owner = 1;
          end
        end
        n_top_checks++;
        for (int n = 0; n < NUM_NODES; n++) begin
          ctx_t ctx = voq_of(node_t'(n), class_t'(3));
          if (top_eligible(ctx)) n_top_waiting++;
          if (top_eligible(
                  ctx
              ) && cycle - eligible_since[ctx] > PASS_OVER &&
                  cycle - last_ctx_alloc[ctx] > PASS_OVER) begin
            error($sformatf("class-3 ctx %0d passed over by ctx %0d", ctx, granted));
          end
        end
        for (int oc = 0; oc < 3 && !granted_owner; oc++) begin
          int owner = stable_owner(oc, 0, int'(PASS_OVER) + 4);
          if (owner >= 0) begin
            ctx_t octx = voq_of(node_t'(owner), class_t'(oc));
            if (octx == granted) continue;
            n_owner_checks++;
            if (owner_eligible(octx)) n_owner_waiting++;
            if (owner_eligible(
                    octx
                ) && cycle - eligible_since[octx] > PASS_OVER &&
                    cycle - last_ctx_alloc[octx] > PASS_OVER) begin
              error($sformatf("owner ctx %0d passed over by ctx %0d", octx, granted));
            end
          end
        end
      end
    endfunction

    // Eligibility as far as the model can tell; another grant in the same cycle proves that
    // a free chunk and pacer tokens were there, and a pool keeps a margin for late frees
    function automatic bit top_eligible(ctx_t ctx);
      node_t n = voq_node(ctx);
      if (pstate[n] != PS_SYNC || !enabled(n)) return 0;
      if (held[ctx] < int'(cfg.standing_credit) && standing_full[ctx]) return 1;
      if (spare_on() && outstanding + 4 > ROB_CHUNKS - SPARE_CHUNKS) return 0;
      if (held[ctx] < int'(cfg.standing_credit)) return 1;
      return seq_lt(
          {gedge[ctx] + 1'b1, 2'b00}, demand[ctx]
      ) && top_extra() + 4 < int'(cfg.class_pool[3]);
    endfunction

    function automatic bit owner_eligible(ctx_t ctx);
      node_t n = voq_node(ctx);
      int c = int'(voq_class(ctx));
      if (pstate[n] != PS_SYNC || !enabled(n)) return 0;
      if (spare_on() && outstanding + 4 > ROB_CHUNKS - SPARE_CHUNKS) return 0;
      return seq_lt(
          {gedge[ctx] + 1'b1, 2'b00}, demand[ctx]
      ) && class_held(
          c
      ) + 4 < int'(cfg.class_pool[c]);
    endfunction

    // E passed the end of the context's oldest held chunk, or a flush discarded it
    function void on_pass(ctx_t ctx);
      if (held[ctx] == 0) begin
        error($sformatf("pass of ctx %0d, which holds no chunk", ctx));
        return;
      end
      if (voq_class(ctx) == 2'd3 && held[ctx] > standing_at[ctx]) top_extra_count--;
      class_count[voq_class(ctx)]--;
      held[ctx]--;
      last_pass[ctx] = cycle;
    endfunction

    // The space of a chunk is back
    function void on_free(chunk_free_t f);
      if (!out[f.pchunk]) error($sformatf("free of pchunk %0d not out", f.pchunk));
      out[f.pchunk] = 0;
      outstanding--;
      net_bytes -= longint'(CHUNK_BYTES) - longint'(f.used_bytes);
      refund_now = 16 * (longint'(CHUNK_BYTES) - longint'(f.used_bytes));
    endfunction

    // The flush of a restart also discards what a disable left to flush. A disable flush still
    // queued when the peer is enabled again may run before or after its VOQ_STATE RESTART, or
    // be the restart's flush when the two meet in the sequencer.
    function void on_flush(node_t n);
      if (pstate[n] == PS_REQ) begin
        pstate[n] = PS_FLUSHED;
        if (drop_due[n]) begin
          drop_due[n] = 0;
          flush_again[n] = 1;
          n_drops++;
        end
      end else if (pstate[n] == PS_FLUSHED && flush_again[n]) begin
        flush_again[n] = 0;
      end else if (pstate[n] != PS_SYNC && drop_due[n]) begin
        drop_due[n] = 0;
        n_drops++;
      end else begin
        error($sformatf("flush of peer %0d in state %s", n, pstate[n].name()));
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ctx_t ctx = voq_of(n, class_t'(c));
        gedge[ctx] = '0;
        demand[ctx] = '0;
        answer_due[ctx] = 0;
        last_sent_edge[ctx] = '0;
        standing_full[ctx] = 0;
        standing_full_late[ctx] = 0;
      end
      restart_tight[n] = 0;
    endfunction

    // GRANT accepted by ltx in this cycle; sync and epoch are the design's outputs
    function void on_grant(grant_msg_t g, logic sync, epoch_t out_epoch);
      node_t n = g.peer;
      ctx_t  ctx = voq_of(g.peer, g.cls);
      if (!enabled(n)) error($sformatf("GRANT to disabled peer %0d", n));
      if (cycle < holdoff_end && (g.restart || g.restart_ack)) begin
        error($sformatf("restart GRANT to %0d inside the hold-off", n));
      end
      if (g.restart_ack) begin
        n_acks++;
        if (g.cls != 2'd3) error("RESTART_ACK not in class 3");
        if (g.sent_edge != seq_t'(cfg.standing_credit)) begin
          error(
              $sformatf(
              "RESTART_ACK to %0d sent_edge %0d, STANDING %0d", n, g.sent_edge, cfg.standing_credit
              ));
        end
        if (pstate[n] == PS_FLUSHED) begin
          // The new epoch steps over the one the source reported
          epoch_t next = epoch[n] + 1'b1;
          if (next == request_epoch[n]) begin
            next = next + 1'b1;
            n_epoch_skips++;
          end
          if (g.epoch != next)
            error($sformatf("peer %0d epoch %0d, expected %0d", n, g.epoch, next));
          // The answer carries the standing chunks placed so far. Only the spare rule holds
          // them back, and the rest follows in later GRANTs.
          if (chunk_lt(
                  gedge[ctx], g.grant_edge
              ) || int'(g.grant_edge) > int'(cfg.standing_credit)) begin
            error($sformatf("peer %0d RESTART_ACK edge %0d, %0d placed", n, g.grant_edge, gedge[ctx]
                  ));
          end
          if (!restart_tight[n] && (g.grant_edge != chunk_no_t'(cfg.standing_credit) ||
                                    gedge[ctx] != chunk_no_t'(cfg.standing_credit))) begin
            error($sformatf(
                  "peer %0d RESTART_ACK edge %0d with %0d placed and no spare rule, expected %0d",
                  n,
                  g.grant_edge,
                  gedge[ctx],
                  cfg.standing_credit
                  ));
          end
          if (int'(g.grant_edge) < int'(cfg.standing_credit)) n_short_acks++;
          if (!sync || out_epoch != next) error($sformatf("peer %0d sync outputs wrong", n));
          epoch[n] = next;
          pstate[n] = PS_SYNC;
          flush_again[n] = 0;
          ack_cycle[n] = cycle;
          first_ack_cycle[n] = cycle;
          exp_done++;
        end else if (pstate[n] == PS_SYNC && repeat_due[n] > 0) begin
          if (g.epoch != epoch[n]) error($sformatf("repeated ACK to %0d has a new epoch", n));
          if (chunk_lt(gedge[ctx], g.grant_edge)) error("repeated ACK edge beyond G");
          if (chunk_lt(g.grant_edge, repeat_min[n])) begin
            error($sformatf(
                  "repeated ACK to %0d edge %0d below G %0d at the repeat",
                  n,
                  g.grant_edge,
                  repeat_min[n]
                  ));
          end
          repeat_due[n] = 0;
        end else begin
          error($sformatf("unexpected RESTART_ACK to %0d in state %s", n, pstate[n].name()));
        end
      end else if (g.restart) begin
        n_restart_grants++;
        if (pstate[n] == PS_SYNC || pstate[n] == PS_OFF) begin
          error($sformatf("GRANT RESTART to peer %0d in state %s", n, pstate[n].name()));
        end
        // A VOQ_STATE that reaches a draining context is ignored, so only a GRANT RESTART
        // queued before the restart began may leave during it
        if ((pstate[n] == PS_REQ || pstate[n] == PS_FLUSHED) && cycle - request_cycle[n] > 200) begin
          error($sformatf("GRANT RESTART to peer %0d while it drains", n));
        end
        if (g.epoch != '0 || grant_guard(g) != cfg.guard_time) begin
          error($sformatf(
                "GRANT RESTART to peer %0d with epoch %0d and guard %0d", n, g.epoch, grant_guard(g)
                ));
        end
        restart_due[n] = 0;
        last_restart_grant[n] = cycle;
      end else begin
        // A GRANT loaded before the restart began may leave after it
        if ((pstate[n] == PS_REQ || pstate[n] == PS_FLUSHED) && g.epoch == epoch[n]) return;
        if (pstate[n] != PS_SYNC) begin
          error($sformatf("GRANT to peer %0d in state %s", n, pstate[n].name()));
          return;
        end
        if (g.epoch != epoch[n]) error($sformatf("GRANT to %0d with epoch %0d", n, g.epoch));
        if (chunk_lt(gedge[ctx], g.grant_edge)) begin
          error($sformatf("ctx %0d GRANT edge %0d beyond placed %0d", ctx, g.grant_edge, gedge[ctx]
                ));
        end
        if (chunk_lt(g.grant_edge, last_sent_edge[ctx])) error("GRANT edge went back");
        last_sent_edge[ctx] = g.grant_edge;
        if (answer_due[ctx] && !chunk_lt(g.grant_edge, answer_min[ctx])) begin
          answer_due[ctx] = 0;
          n_answers++;
        end
      end
    endfunction

    int live_nodes[$];

    // Once a cycle, after the port events
    function void tick(owner_snap_t owners);
      spare_hist = {spare_hist[2:0], spare_on()};
      for (int n = 0; n < NUM_NODES; n++) begin
        if (pstate[n] == PS_FLUSHED && |spare_hist) restart_tight[n] = 1;
      end
      owner_hist.push_front(owners);
      if (owner_hist.size() > 40) void'(owner_hist.pop_back());
      foreach (live_nodes[k]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ctx_t i = voq_of(node_t'(live_nodes[k]), class_t'(c));
          bit   eligible;
          eligible = (c == 3) ? top_eligible(i) : owner_eligible(i);
          if (!eligible) eligible_since[i] = cycle;
          if (answer_due[i] && cycle - answer_cycle[i] > ANSWER_TIMEOUT) begin
            error($sformatf("VOQ_STATE of ctx %0d unanswered", i));
            answer_due[i] = 0;
          end
        end
      end
      foreach (live_nodes[k]) begin
        int n = live_nodes[k];
        if (cycle < holdoff_end) last_restart_grant[n] = cycle;
        if (restart_due[n] && cycle - restart_due_cycle[n] > ANSWER_TIMEOUT) begin
          error($sformatf("VOQ_STATE from unsynchronised %0d not answered with RESTART", n));
          restart_due[n] = 0;
        end
        if (pstate[n] == PS_UNSYNC &&
            cycle - last_restart_grant[n] > longint'(cfg.resync_period) + 200) begin
          error($sformatf("no GRANT RESTART to unsynchronised peer %0d", n));
          last_restart_grant[n] = cycle;
        end
      end
      step_pacer();
      // Pacer: net grants never outrun the fill plus the bucket bounds
      if (net_bytes * 16 > (cycle - pacer_start) * longint'(cfg.pacer_rate) +
          (top_traffic ? 16 * PACER_DEBT : 0)) begin
        error($sformatf("pacer overdrawn: %0d bytes in %0d cycles", net_bytes, cycle - pacer_start
              ));
        pacer_start = cycle;
        net_bytes   = 0;
      end
    endfunction

    // Bucket of the previous design cycle: fill below the depth, refund, then the take.
    // Frees reach the design a cycle after they are driven, hence the two-entry line.
    function void step_pacer();
      longint refund = 0;
      longint slack = longint'(cfg.pacer_rate);
      refund_line.push_back(refund_now);
      refund_now = 0;
      if (refund_line.size() > 2) refund = refund_line.pop_front();
      if (tokens < 16 * PACER_DEPTH) tokens += longint'(cfg.pacer_rate);
      tokens += refund;
      if (take_now != 0 || take_forced) tokens -= 16 * longint'(CHUNK_BYTES);
      if (tokens > 16 * PACER_DEPTH) tokens = 16 * PACER_DEPTH;
      if (take_forced && tokens < -16 * PACER_DEBT) tokens = -16 * PACER_DEBT;
      if (take_now == 1 && tokens < -slack) begin
        error($sformatf("class 0-2 grant took the pacer to %0d", tokens / 16));
      end
      if (take_now == 2 && tokens < -16 * PACER_DEBT - slack) begin
        error($sformatf("class-3 grant took the pacer to %0d", tokens / 16));
      end
      take_now = 0;
      take_forced = 0;
    endfunction

    function void final_check(int done, int repeats, int stale);
      for (int i = 0; i < NUM_CTX; i++) begin
        if (answer_due[i]) error($sformatf("VOQ_STATE of ctx %0d never answered", i));
      end
      for (int n = 0; n < NUM_NODES; n++) begin
        if (repeat_due[n] > 0) error($sformatf("repeated RESTART of %0d never answered", n));
        if (drop_due[n]) error($sformatf("disabled peer %0d never flushed", n));
      end
      if (done != exp_done) error($sformatf("restart_done %0d, expected %0d", done, exp_done));
      if (repeats != exp_repeat) begin
        error($sformatf("restart_repeat %0d, expected %0d", repeats, exp_repeat));
      end
      if (stale < exp_stale || stale > exp_stale + exp_stale_open) begin
        error($sformatf(
              "stale_vs %0d, expected %0d to %0d", stale, exp_stale, exp_stale + exp_stale_open));
      end
    endfunction
  endclass

endpackage
