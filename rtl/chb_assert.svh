// Assertion macros shared by every module.
`ifndef CHB_ASSERT_SVH
`define CHB_ASSERT_SVH

`ifdef SYNTHESIS
`define CHB_ASSERT(name, prop)
`define CHB_ASSERT_KNOWN(name, sig)
`define CHB_COVER(name, prop)
`define CHB_ASSERT_I(name, expr)
`else
// Concurrent check on the rising edge, off while in reset
`define CHB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
  else $error("%m: %s failed", `"name`");

`define CHB_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
  else $error("%m: %s unknown", `"name`");

`define CHB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Immediate check for use inside always blocks
`define CHB_ASSERT_I(name, expr) \
  name : assert (expr) else $error("%m: %s failed", `"name`");
`endif

`endif
