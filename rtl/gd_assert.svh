// Assertion macros; every module that includes this has clk_i and rst_ni

`ifndef GD_ASSERT_SVH
`define GD_ASSERT_SVH

`ifndef SYNTHESIS
`define GD_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define GD_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"name`");

`define GD_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define GD_ASSERT(name, prop)
`define GD_ASSERT_KNOWN(name, sig)
`define GD_COVER(name, prop)
`endif

`endif
