# Adagrad response credits: prove by k-induction of depth 2, without a bound.
# The cover task goes to depth 16, and saturate to depth 262, because the
# count saturates only after 255 grants.

[tasks]
check
cover
prove
saturate

[options]
check: mode bmc
check: depth 16
cover: mode cover
cover: depth 16
cover: vcd off
prove: mode prove
prove: depth 2
saturate: mode cover
saturate: depth 262
saturate: vcd off

[engines]
check: abc bmc3
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla
saturate: smtbmc yices

[script]
~saturate: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=16 -I rtl -I checkers --top bzt_ada_credit_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_ada_pkg.sv rtl/bzt_reg_slice.sv rtl/bzt_ada_issue.sv checkers/bzt_ada_credit_rules.sv ada_credit.sv
saturate: read_slang -D SYNTHESIS -D FORMAL -D SATURATE -I rtl -I checkers --top bzt_ada_credit_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_ada_pkg.sv rtl/bzt_reg_slice.sv rtl/bzt_ada_issue.sv checkers/bzt_ada_credit_rules.sv ada_credit.sv
prep -top bzt_ada_credit_formal
flatten
memory_map
opt -fast
techmap
opt -fast

[files]
rtl ../rtl
checkers ../dv/checkers
ada_credit.sv
