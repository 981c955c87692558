// Checker placement for lfa_egrant

bind lfa_egrant lfa_egrant_props u_egrant_props (.*);

// One hold check per clock gate, named after its gate
bind lfa_egrant lfa_gate_stable_props #(
    .WIDTH($bits({free_q}))
) u_free_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_free_gate.en_i),
    .q_i   ({free_q})
);
bind lfa_egrant lfa_gate_stable_props #(
    .WIDTH($bits({alloc_o}))
) u_alloc_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_alloc_gate.en_i),
    .q_i   ({alloc_o})
);
bind lfa_egrant lfa_gate_props #(
    .WIDTH($bits({hungry_q, sent_known_q}))
) u_map_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_map_gate.en_i),
    .d_i   ({hungry_d, sent_known_d}),
    .q_i   ({hungry_q, sent_known_q})
);
bind lfa_egrant_account lfa_gate_props #(
    .WIDTH($bits({grant_known_q, held3_q, standing_full_q, standing_held_q}))
) u_known_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_known_gate.en_i),
    .d_i   ({grant_known_d, held3_d, standing_full_d, standing_held_d}),
    .q_i   ({grant_known_q, held3_q, standing_full_q, standing_held_q})
);
bind lfa_egrant_cap lfa_gate_stable_props #(
    .WIDTH($bits(
        {
          capped_q,
          now_q,
          count_q,
          buf_node_q,
          buf_ends_q,
          buf_count_q,
          head_q,
          tail_q,
          ram_count_q,
          read_q
        }
    ))
) u_cap_gate_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .en_i(u_cap_gate.en_i),
    .q_i({
      capped_q,
      now_q,
      count_q,
      buf_node_q,
      buf_ends_q,
      buf_count_q,
      head_q,
      tail_q,
      ram_count_q,
      read_q
    })
);
bind lfa_egrant_pacer lfa_gate_props #(
    .WIDTH($bits({tokens_q, low_one_q, low_two_q, top_one_q, top_two_q}))
) u_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_gate.en_i),
    .d_i   ({tokens_d, flags_d}),
    .q_i   ({tokens_q, low_one_q, low_two_q, top_one_q, top_two_q})
);
bind lfa_egrant_queue lfa_gate_stable_props #(
    .WIDTH($bits({grant_valid_o, grant_o, skid_valid_q, skid_q}))
) u_out_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_out_gate.en_i),
    .q_i   ({grant_valid_o, grant_o, skid_valid_q, skid_q})
);
bind lfa_egrant_queue lfa_gate_props #(
    .WIDTH($bits({ack_q, restart_q, ctx_q}))
) u_pend_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_pend_gate.en_i),
    .d_i   ({ack_d, restart_d, ctx_d}),
    .q_i   ({ack_q, restart_q, ctx_q})
);
bind lfa_egrant_restart lfa_gate_stable_props #(
    .WIDTH($bits({state_q, cur_q, cur_drop_q, count_q, placed_q}))
) u_fsm_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_fsm_gate.en_i),
    .q_i   ({state_q, cur_q, cur_drop_q, count_q, placed_q})
);
bind lfa_egrant_restart lfa_gate_stable_props #(
    .WIDTH($bits({holdoff_q, holdoff_done_q}))
) u_holdoff_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_holdoff_gate.en_i),
    .q_i   ({holdoff_q, holdoff_done_q})
);
bind lfa_egrant_restart lfa_gate_stable_props #(
    .WIDTH($bits({resync_q}))
) u_resync_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_resync_gate.en_i),
    .q_i   ({resync_q})
);
bind lfa_egrant_restart lfa_gate_stable_props #(
    .WIDTH($bits({now_q, sweep_q}))
) u_guard_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_guard_gate.en_i),
    .q_i   ({now_q, sweep_q})
);
bind lfa_egrant_restart lfa_gate_props #(
    .WIDTH($bits({en_q, sync_q, busy_q, req_q, drop_q, want_q, guard_q, ack_set_o, restart_set_o}))
) u_peer_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_peer_gate.en_i),
    .d_i   ({en_d, sync_d, busy_d, req_d, drop_d, want_d, guard_d, ack_set_d, restart_set_d}),
    .q_i   ({en_q, sync_q, busy_q, req_q, drop_q, want_q, guard_q, ack_set_o, restart_set_o})
);
bind lfa_egrant_restart lfa_gate_props #(
    .WIDTH($bits({epoch_q, req_epoch_q}))
) u_epoch_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_epoch_gate.en_i),
    .d_i   ({epoch_d, req_epoch_d}),
    .q_i   ({epoch_q, req_epoch_q})
);
bind lfa_egrant_restart lfa_gate_props #(
    .WIDTH($bits({ack_time_q}))
) u_ack_time_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_ack_time_gate.en_i),
    .d_i   ({ack_time_d}),
    .q_i   ({ack_time_q})
);
bind lfa_egrant_vs lfa_gate_stable_props #(
    .WIDTH($bits({vs1_q}))
) u_vs1_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_vs1_gate.en_i),
    .q_i   ({vs1_q})
);
bind lfa_egrant_vs lfa_gate_stable_props #(
    .WIDTH($bits({vs_wr_ctx_q, vs_wr_sent_q, vs_wr_demand_q, edge_o}))
) u_wr_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_wr_gate.en_i),
    .q_i   ({vs_wr_ctx_q, vs_wr_sent_q, vs_wr_demand_q, edge_o})
);

// Invariants of the cap queue that the induction of its gate check needs. Each node is queued
// at most once, so at the proof size the head buffer holds every entry and the list RAM stays
// unused.
bind lfa_egrant_cap lfa_gate_helper_props #(
    .COUNT(8)
) u_cap_gate_helpers (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hold_i({
      32'(count_q) == 32'(buf_count_q) + 32'(read_q) + 32'(ram_count_q),
      buf_count_q <= 2'(BUF_DEPTH),
      !read_q || buf_count_q < 2'(BUF_DEPTH),
      32'($countones(capped_q)) == 32'(count_q),
      !push || !capped_q[commit_node_i],
      buf_count_q == '0 || capped_q[buf_node_q[0]],
      buf_count_q < 2'd2 || (capped_q[buf_node_q[1]] && buf_node_q[0] != buf_node_q[1]),
      NUM_NODES > BUF_DEPTH || (ram_count_q == '0 && !read_q)
    })
);
