// Property macros shared by the formal checkers

`ifndef LFA_FORMAL_SVH
`define LFA_FORMAL_SVH

// Yosys takes a clocked property of one expression, so the reset gate is folded into it.
// Simulation runs the same expression as a concurrent assertion with a disable clause.
`ifdef FORMAL
`define LFA_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) !rst_ni || !live_q || (expr));
`define LFA_ASSUME(name, expr) \
  name: assume property (@(posedge clk_i) !rst_ni || (expr));
`define LFA_REACH(name, expr) \
  name: cover property (@(posedge clk_i) rst_ni && live_q && (expr));
`else
`define LFA_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || !live_q) (expr)) \
    else $error("%m: %s", `"name`");
// In simulation an assumption checks the stimulus
`define LFA_ASSUME(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: stimulus broke %s", `"name`");
`define LFA_REACH(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni || !live_q) (expr));
`endif

`endif
