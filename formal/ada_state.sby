# Adagrad state step: prove and faults by k-induction of depth 4, without a
# bound. The cover task goes to depth 48, because a READ that meets an
# update's rate and a poisoned update of a written word come only after the
# first update's rate, near step 38.

[tasks]
check
cover
prove
faults

[options]
check: mode bmc
check: depth 42
cover: mode cover
cover: depth 48
cover: vcd off
prove: mode prove
prove: depth 4
faults: mode prove
faults: depth 4

[engines]
check: abc bmc3
cover: smtbmc yices
prove: smtbmc bitwuzla
faults: smtbmc bitwuzla

[script]
check: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=42 -I rtl -I checkers --top bzt_ada_state_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_ada_pkg.sv rtl/bzt_fp_add.sv rtl/bzt_secded_enc.sv rtl/bzt_secded_dec.sv ada_state_store.sv rtl/bzt_ada_state.sv checkers/bzt_ada_state_rules.sv ada_state.sv
prove: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=42 -I rtl -I checkers --top bzt_ada_state_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_ada_pkg.sv rtl/bzt_fp_add.sv rtl/bzt_secded_enc.sv rtl/bzt_secded_dec.sv ada_state_store.sv rtl/bzt_ada_state.sv checkers/bzt_ada_state_rules.sv ada_state.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=48 -D STORE_FAULTS -I rtl -I checkers --top bzt_ada_state_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_ada_pkg.sv rtl/bzt_fp_add.sv rtl/bzt_secded_enc.sv rtl/bzt_secded_dec.sv ada_state_store.sv rtl/bzt_ada_state.sv checkers/bzt_ada_state_rules.sv ada_state.sv
faults: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=42 -D STORE_FAULTS -I rtl -I checkers --top bzt_ada_state_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_ada_pkg.sv rtl/bzt_fp_add.sv rtl/bzt_secded_enc.sv rtl/bzt_secded_dec.sv ada_state_store.sv rtl/bzt_ada_state.sv checkers/bzt_ada_state_rules.sv ada_state.sv
prep -top bzt_ada_state_formal
flatten
memory_map
opt -fast
techmap
opt -fast

[files]
rtl ../rtl
checkers ../dv/checkers
ada_state.sv
ada_state_store.sv
