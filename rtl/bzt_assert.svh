// Assertion macros

`ifndef BZT_ASSERT_SVH
`define BZT_ASSERT_SVH

`ifndef SYNTHESIS
`define BZT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define BZT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define BZT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define BZT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");

`define BZT_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) ($onehot0(sig))) \
    else $error("%m: %s", `"name`");

`define BZT_ASSERT_INIT(name, cond) \
  initial begin : name \
    assert (cond) else $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define BZT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BZT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define BZT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define BZT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define BZT_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define BZT_ASSERT_INIT(name, cond)
`endif

`endif
