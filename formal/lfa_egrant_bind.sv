// Checker placement for lfa_egrant

bind lfa_egrant lfa_egrant_props u_egrant_props (.*);

// clock gates
bind lfa_egrant lfa_gate_props #(
    .WIDTH(2 * NUM_CTX)
) u_map_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (map_en),
    .d_i   ({hungry_d, sent_known_d}),
    .q_i   ({hungry_q, sent_known_q})
);
bind lfa_egrant_account lfa_gate_props #(
    .WIDTH($bits(grant_known_q) + $bits(held3_q))
) u_known_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (known_en),
    .d_i   ({grant_known_d, held3_d}),
    .q_i   ({grant_known_q, held3_q})
);
bind lfa_egrant_restart lfa_gate_props #(
    .WIDTH($bits(ack_time_q))
) u_ack_time_gate_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (ack_time_en),
    .d_i   (ack_time_d),
    .q_i   (ack_time_q)
);
