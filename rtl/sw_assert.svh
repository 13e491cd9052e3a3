// ============================================================================
// sw_assert.svh : concurrent assertion macros
// ============================================================================

`ifndef SW_ASSERT_SVH
`define SW_ASSERT_SVH

// Synthesis and lint builds define SYNTHESIS to drop the checks
`ifndef SYNTHESIS

`define SW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SW_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define SW_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Known value outside reset
`define SW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `SW_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid held until ready, payload stable while waiting
`define SW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `SW_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`else

`define SW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SW_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define SW_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)

`endif

`endif
