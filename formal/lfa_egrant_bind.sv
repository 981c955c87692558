// Checker placement for lfa_egrant

bind lfa_egrant lfa_egrant_props u_egrant_props (.*);
