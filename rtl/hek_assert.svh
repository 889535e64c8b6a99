// Assertion macros shared by every Helike-EC module
`ifndef HEK_ASSERT_SVH
`define HEK_ASSERT_SVH

`ifndef SYNTHESIS
`define HEK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed", `"name`");
`define HEK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("assertion %s failed: %s unknown", `"name`", `"sig`");
`define HEK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define HEK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HEK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define HEK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
