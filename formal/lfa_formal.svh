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
`define LFA_ASSUME_CFG(name, expr) \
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
// Register values outside a proof's contract are legal for software to write, so in
// simulation they switch the checker off (cfg_ok) until the next reset instead of failing
`define LFA_ASSUME_CFG(name, expr)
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
  logic cfg_left_q; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      live_q <= 1'b0; \
      cfg_left_q <= 1'b0; \
    end else begin \
      live_q <= !cfg_left_q && cfg_ok; \
      cfg_left_q <= cfg_left_q || !cfg_ok; \
    end \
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
