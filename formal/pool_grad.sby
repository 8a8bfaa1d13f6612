[tasks]
check
cover
prove

[options]
check: mode bmc
check: depth 24
cover: mode cover
cover: depth 24
cover: vcd off
prove: mode prove
prove: depth 3

[engines]
check: abc bmc3
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_pool_grad_formal rtl/bzt_pkg.sv rtl/bzt_fp_pkg.sv rtl/bzt_pool_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_queued_bank.sv rtl/bzt_pool_cmd_grad.sv checkers/bzt_pool_grad_rules.sv pool_grad.sv
prep -top bzt_pool_grad_formal
flatten
memory_map
opt -fast
techmap
opt -fast

[files]
rtl ../rtl
checkers ../dv/checkers
pool_grad.sv
