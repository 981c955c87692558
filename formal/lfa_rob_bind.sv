// Checker placement for lfa_rob

bind lfa_rob lfa_rob_props u_rob_props (.*);
