// Assertion macros
`ifndef LK_ASSERT_SVH
`define LK_ASSERT_SVH

`ifndef SYNTHESIS
`define LK_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define LK_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");
`define LK_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define LK_ASSERT(name, prop)
`define LK_ASSERT_KNOWN(name, sig)
`define LK_COVER(name, prop)
`endif

`endif
