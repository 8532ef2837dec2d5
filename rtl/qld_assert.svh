// =============================================================================
// qld_assert.svh : assertion macros shared by every module
// =============================================================================

`ifndef QLD_ASSERT_SVH
`define QLD_ASSERT_SVH

// Concurrent checks, clocked by clk_i and off while rst_ni is low
`ifndef SYNTHESIS
`define QLD_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion failed");
`define QLD_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: unknown value");
`define QLD_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define QLD_ASSERT(name, prop)
`define QLD_ASSERT_KNOWN(name, sig)
`define QLD_COVER(name, prop)
`endif

`endif
