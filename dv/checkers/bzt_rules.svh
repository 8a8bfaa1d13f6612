// Rule assertion macro

`ifndef BZT_RULES_SVH
`define BZT_RULES_SVH

// A rule is one clocked expression, so that the same line runs in the
// simulator and in the proofs, which take no implication or sequence
`define BZT_RULE(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`endif
