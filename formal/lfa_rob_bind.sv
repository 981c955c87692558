// Checker placement for lfa_rob

bind lfa_rob lfa_rob_props u_rob_props (.*);
bind lfa_rob_out lfa_rob_out_props u_out_props (.*);
