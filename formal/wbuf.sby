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
bound: depth 24
boundcover: mode cover
boundcover: depth 24
cover: vcd off
boundcover: vcd off

[engines]
check: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla
bound: abc bmc3
boundcover: smtbmc bitwuzla

[script]
check: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_wbuf_rules.sv wbuf.sv
prove: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_wbuf_rules.sv wbuf.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_wbuf_rules.sv wbuf.sv
bound: read_slang -D SYNTHESIS -D FORMAL -D BOUND -D WBUF_BOUND=16 -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_wbuf_rules.sv wbuf.sv
boundcover: read_slang -D SYNTHESIS -D FORMAL -D BOUND -D WBUF_BOUND=16 -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_wbuf_rules.sv wbuf.sv
prep -top bzt_wbuf_formal

[files]
rtl ../rtl
checkers ../dv/checkers
wbuf.sv
