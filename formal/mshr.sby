[tasks]
check
prove
cover
bound
boundcover

[options]
check: mode bmc
check: depth 24
prove: mode prove
cover: mode cover
cover: depth 24
bound: mode bmc
bound: depth 32
boundcover: mode cover
boundcover: depth 32
cover: vcd off
boundcover: vcd off

[engines]
check: abc bmc3
prove: abc pdr
cover: smtbmc bitwuzla
bound: abc bmc3
boundcover: smtbmc bitwuzla

[script]
check: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr.sv checkers/bzt_mshr_rules.sv mshr.sv
prove: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr.sv checkers/bzt_mshr_rules.sv mshr.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr.sv checkers/bzt_mshr_rules.sv mshr.sv
bound: read_slang -D SYNTHESIS -D FORMAL -D BOUND -D MSHR_BOUND=20 -D COVER_DEPTH=32 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr.sv checkers/bzt_mshr_rules.sv mshr.sv
boundcover: read_slang -D SYNTHESIS -D FORMAL -D BOUND -D MSHR_BOUND=20 -D COVER_DEPTH=32 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr.sv checkers/bzt_mshr_rules.sv mshr.sv
prep -top bzt_mshr_formal

[files]
rtl ../rtl
checkers ../dv/checkers
mshr.sv
