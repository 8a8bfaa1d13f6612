`verilator_config

// Package constants serve builds and units that do not all use each one
lint_off -rule UNUSEDPARAM -file "*/bzt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bzt_h3.svh"
lint_off -rule UNUSEDPARAM -file "*/bzt_pool_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bzt_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/bzt_ada_pkg.sv"

// Assertions are disabled by the asynchronous reset, which Verilator counts
// as a synchronous use of the net
lint_off -rule SYNCASYNCNET

// Outputs left open on purpose: the inference tops drop the core's write
// side, and the core does not use the poison probe answer
lint_off -rule PINCONNECTEMPTY -file "*/bzt_infer_top.sv"
lint_off -rule PINCONNECTEMPTY -file "*/bzt_pool_infer_top.sv"
lint_off -rule PINCONNECTEMPTY -file "*/bzt_core.sv"

// Tagpipe takes the way count as a parameter so that proofs can build it at
// four ways. It defaults to the package value, which it hides on purpose.
lint_off -rule VARHIDDEN -file "*/bzt_tagpipe*.sv" -match "*'NumWays'*"
