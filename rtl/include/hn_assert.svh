// ============================================================================
// hn_assert.svh : assertion macros
// ============================================================================

`ifndef HN_ASSERT_SVH
`define HN_ASSERT_SVH

// Assertions are left out of synthesis and of SYNTHESIS-defined lint runs.
`ifndef SYNTHESIS
`define HN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("%m: assertion %s failed", `"name`");

`define HN_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("%m: assumption %s failed", `"name`");

`define HN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// A valid must hold, with its payload stable, until ready
`define HN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
  else $error("%m: handshake %s dropped or changed", `"name`");

`define HN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
  else $error("%m: %s is unknown", `"name`");
`else
`define HN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HN_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define HN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define HN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define HN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
