// =============================================================================
// thc_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef THC_ASSERT_SVH
`define THC_ASSERT_SVH

// Assertions drop out of synthesis and of builds that define THC_NO_ASSERT.
`ifndef SYNTHESIS
`ifndef THC_NO_ASSERT
`define THC_ASSERTS_ON
`endif
`endif

`ifdef THC_ASSERTS_ON

`define THC_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define THC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define THC_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $error("%m: parameter check %s failed", `"name`"); \
  end

`define THC_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define THC_ASSERT(name, prop, clk, rst_n)
`define THC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define THC_ASSERT_INIT(name, cond)
`define THC_COVER(name, prop, clk, rst_n)

`endif

`endif
