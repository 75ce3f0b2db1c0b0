// Assertion macros; simulation only
`ifndef DOR_ASSERT_SVH
`define DOR_ASSERT_SVH

`ifndef SYNTHESIS
`define DOR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define DOR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`define DOR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define DOR_ASSERT_INIT(name, cond) \
  initial begin : name \
    assert (cond) else $fatal(1, "%m: %s", `"cond`"); \
  end
`else
`define DOR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define DOR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define DOR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define DOR_ASSERT_INIT(name, cond)
`endif

`endif
