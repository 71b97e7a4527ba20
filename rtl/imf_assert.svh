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
// Flag that depth clocks have passed since reset, so look-backs stay inside it
`define IMF_SETTLED(flag, depth) \
  int unsigned flag``_count_q; \
  logic flag; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) flag``_count_q <= 0; \
    else if (flag``_count_q < (depth)) flag``_count_q <= flag``_count_q + 1; \
  end \
  assign flag = flag``_count_q >= (depth);
`else
`define IMF_ASSERT(name, prop)
`define IMF_ASSERT_STB(name, prop)
`define IMF_ASSERT_KNOWN(name, sig)
`define IMF_COVER(name, prop)
`define IMF_SETTLED(flag, depth)
`endif

`endif
