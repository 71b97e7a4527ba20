// Assertion macros

`ifndef IMF_ASSERT_SVH
`define IMF_ASSERT_SVH

`ifndef SYNTHESIS
`define IMF_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`define IMF_ASSERT_STB(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) pfd_stb_i |-> (prop)) \
    else $error("%m: %s failed", `"name`");
`define IMF_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s has unknown bits", `"name`");
`define IMF_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define IMF_ASSERT(name, prop)
`define IMF_ASSERT_STB(name, prop)
`define IMF_ASSERT_KNOWN(name, sig)
`define IMF_COVER(name, prop)
`endif

`endif
