// Property macros shared by the formal checkers

`ifndef LFA_FORMAL_SVH
`define LFA_FORMAL_SVH

// Yosys takes a clocked property of one expression, so the reset gate is folded into it.
// Simulation runs the same expression as a concurrent assertion with a disable clause.
`ifdef FORMAL
`define LFA_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) !rst_ni || !live_q || (expr));
`define LFA_PROVE_IF(name, rule, expr) \
  name: assert property (@(posedge clk_i) !rst_ni || !live_q || (expr));
`define LFA_ASSUME(name, expr) \
  name: assume property (@(posedge clk_i) !rst_ni || (expr));
`define LFA_ASSUME_CFG(name, expr) \
  name: assume property (@(posedge clk_i) !rst_ni || (expr));
`define LFA_REACH(name, expr) \
  name: cover property (@(posedge clk_i) rst_ni && live_q && (expr));
`else
`define LFA_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || !live_q) (expr)) \
    else $error("%m: %s", `"name`");
`define LFA_PROVE_IF(name, rule, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || !live_q || !(rule)) (expr)) \
    else $error("%m: %s", `"name`");
// In simulation an assumption checks the stimulus
`define LFA_ASSUME(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: stimulus broke %s", `"name`");
// Software may write registers outside a proof's rules, and one register at a time a legal
// set can pass through illegal values. In simulation a broken rule turns off only the
// properties that name it (LFA_PROVE_IF), and only while it is broken. Each change is printed,
// and a rule still broken at the end fails the run, because its properties went unchecked.
`define LFA_ASSUME_CFG(name, expr) \
  logic name``_held_q; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      name``_held_q <= 1'b1; \
    end else begin \
      if (name``_held_q && !(expr)) \
        $display("%m: register rule %s broken at %0t, its properties are off", `"name`", $time); \
      if (!name``_held_q && (expr)) \
        $display("%m: register rule %s holds again at %0t, its properties are on", `"name`", \
                 $time); \
      name``_held_q <= (expr); \
    end \
  end \
  final begin \
    if (rst_ni === 1'b1 && !(expr)) \
      $error("%m: register rule %s is broken at the end of the run, so its properties were off", \
             `"name`"); \
  end
`define LFA_REACH(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni || !live_q) (expr));
`endif

// Live flag of a checker, set from the first cycle after reset. A proof trace has exactly one
// reset, in its first cycle.
`ifdef FORMAL
`define LFA_CHECKER_LIVE \
  logic live_q; \
  logic boot_q = 1'b0; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) live_q <= 1'b0; \
    else live_q <= 1'b1; \
  end \
  always_ff @(posedge clk_i) begin \
    boot_q <= 1'b1; \
  end \
  m_boot_reset: assume property (@(posedge clk_i) boot_q || !rst_ni); \
  m_boot_run: assume property (@(posedge clk_i) !boot_q || rst_ni);
`else
`define LFA_CHECKER_LIVE \
  logic live_q; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) live_q <= 1'b0; \
    else live_q <= 1'b1; \
  end
`endif

// Registers are static in a proof. The testbenches rewrite them between phases, as software
// does, and every property is checked across those writes.
`ifdef FORMAL
`define LFA_CHECKER_CFG_STATIC \
  cfg_t cfg_q; \
  always_ff @(posedge clk_i) begin \
    cfg_q <= cfg_i; \
  end \
  `LFA_ASSUME(m_cfg_static, !live_q || cfg_i == cfg_q)
`else
`define LFA_CHECKER_CFG_STATIC
`endif

`endif
