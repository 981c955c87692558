// Assertion macros, compiled out for synthesis

`ifndef LFA_ASSERT_SVH
`define LFA_ASSERT_SVH

`ifndef SYNTHESIS
`define LFA_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define LFA_ASSERT_NEXT(name, trig, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (trig) |=> (prop)) \
    else $error("%m: %s", `"name`");

// Valid held, payload stable until ready
`define LFA_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> (valid)) else $error("%m: %s valid dropped", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> $stable(payload)) else $error("%m: %s payload moved", `"name`");

`define LFA_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

`define LFA_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define LFA_ASSERT(name, prop, clk, rst_n)
`define LFA_ASSERT_NEXT(name, trig, prop, clk, rst_n)
`define LFA_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define LFA_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LFA_COVER(name, prop, clk, rst_n)
`endif

`endif
