// Checker placement for lfa_rob

bind lfa_rob lfa_rob_props u_rob_props (.*);
bind lfa_rob_out lfa_rob_out_props u_out_props (.*);

// One hold check per clock gate, named after its gate
bind lfa_rob_table lfa_gate_props #(
    .WIDTH($bits({state_q}))
) u_state_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_state_gate.en_i),
    .d_i   ({state_d}),
    .q_i   ({state_q})
);
bind lfa_rob_table lfa_gate_props #(
    .WIDTH($bits({ct_valid_q, ct_ctx_q, ct_chunk_q}))
) u_table_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_table_gate.en_i),
    .d_i   ({ct_valid_d, ct_ctx_d, ct_chunk_d}),
    .q_i   ({ct_valid_q, ct_ctx_q, ct_chunk_q})
);
bind lfa_rob_table lfa_gate_props #(
    .WIDTH($bits({expect_q, head_missing_q}))
) u_expect_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_expect_gate.en_i),
    .d_i   ({expect_d, head_missing_d}),
    .q_i   ({expect_q, head_missing_q})
);
bind lfa_rob_table lfa_gate_props #(
    .WIDTH($bits({ready_q}))
) u_ready_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_ready_gate.en_i),
    .d_i   ({ready_d}),
    .q_i   ({ready_q})
);
bind lfa_rob_arrive lfa_gate_stable_props #(
    .WIDTH($bits({check_stream_q, check_hdr_q}))
) u_check_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_check_gate.en_i),
    .q_i   ({check_stream_q, check_hdr_q})
);
bind lfa_rob_arrive lfa_gate_stable_props #(
    .WIDTH($bits(beat_q))
) u_beat_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_beat_gate.en_i),
    .q_i   (beat_q)
);
bind lfa_rob_arrive lfa_gate_stable_props #(
    .WIDTH($bits(cell_q))
) u_cell_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_cell_gate.en_i),
    .q_i   (cell_q)
);
// The forwarding registers are read only under their valid bits, so we check what a read can
// see: the payload loads freely in the proof while valid is low, which the real gate prevents.
bind lfa_rob_check lfa_gate_props #(
    .WIDTH($bits({e_fwd_q, evidence_fwd_q, used_fwd_q}))
) u_fwd_gate_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .en_i(u_fwd_gate.en_i),
    .d_i({
      e_write_i.valid ? e_write_i : '0,
      evidence_write.valid ? evidence_write : '0,
      used_write.valid ? used_write : '0
    }),
    .q_i({
      e_fwd_q.valid ? e_fwd_q : '0,
      evidence_fwd_q.valid ? evidence_fwd_q : '0,
      used_fwd_q.valid ? used_fwd_q : '0
    })
);
bind lfa_rob_check lfa_gate_props #(
    .WIDTH($bits({evidence_clear_q, e_clear_q}))
) u_clear_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_clear_gate.en_i),
    .d_i   ({evidence_clear_d, e_clear_d}),
    .q_i   ({evidence_clear_q, e_clear_q})
);
bind lfa_rob_check lfa_gate_props #(
    .WIDTH($bits({fresh_q}))
) u_fresh_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_fresh_gate.en_i),
    .d_i   ({fresh_d}),
    .q_i   ({fresh_q})
);
bind lfa_rob_edge lfa_gate_stable_props #(
    .WIDTH($bits({e1_q}))
) u_e1_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_e1_gate.en_i),
    .q_i   ({e1_q})
);
bind lfa_rob_edge lfa_gate_stable_props #(
    .WIDTH($bits({e2_ctx_q, e2_chunk_q, e2_cam_q, e2_mask_q}))
) u_e2_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_e2_gate.en_i),
    .q_i   ({e2_ctx_q, e2_chunk_q, e2_cam_q, e2_mask_q})
);
bind lfa_rob_edge lfa_gate_props #(
    .WIDTH($bits(sent_fwd_q))
) u_fwd_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_fwd_gate.en_i),
    .d_i   (sent_write.valid ? sent_write : '0),
    .q_i   (sent_fwd_q.valid ? sent_fwd_q : '0)
);
bind lfa_rob_edge lfa_gate_props #(
    .WIDTH($bits({sent_clear_q}))
) u_clear_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_clear_gate.en_i),
    .d_i   ({sent_clear_d}),
    .q_i   ({sent_clear_q})
);
bind lfa_rob_flush lfa_gate_stable_props #(
    .WIDTH($bits({state_q, src_q, cls_q, index_q, pend_q, done_q}))
) u_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_gate.en_i),
    .q_i   ({state_q, src_q, cls_q, index_q, pend_q, done_q})
);
bind lfa_rob_out lfa_gate_stable_props #(
    .WIDTH($bits({low_queue_q, top_queue_q}))
) u_queue_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_queue_gate.en_i),
    .q_i   ({low_queue_q, top_queue_q})
);
bind lfa_rob_out lfa_gate_stable_props #(
    .WIDTH($bits({pipe_meta_q}))
) u_meta_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_meta_gate.en_i),
    .q_i   ({pipe_meta_q})
);
bind lfa_rob_out lfa_gate_stable_props #(
    .WIDTH($bits({fifo_q}))
) u_fifo_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_fifo_gate.en_i),
    .q_i   ({fifo_q})
);
bind lfa_rob_release lfa_gate_stable_props #(
    .WIDTH($bits({idle_cnt_q}))
) u_idle_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_idle_gate.en_i),
    .q_i   ({idle_cnt_q})
);
bind lfa_rob_sweep lfa_gate_props #(
    .WIDTH($bits({stamped_q}))
) u_stamped_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (u_stamped_gate.en_i),
    .d_i   ({stamped_d}),
    .q_i   ({stamped_q})
);
