[tasks]
check rules
cover rules
bound boundenv
boundcover boundenv
reach boundenv
prove rules

[options]
check: mode bmc
check: depth 24
cover: mode cover
cover: depth 24
cover: vcd off
bound: mode bmc
bound: depth 47
boundcover: mode cover
boundcover: depth 47
boundcover: vcd off
reach: mode cover
reach: depth 47
reach: vcd off
prove: mode prove
prove: depth 8

[engines]
check: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound: abc scorr; bmc3
boundcover: smtbmc yices
reach: smtbmc yices
prove: smtbmc bitwuzla

[script]
rules: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_held_limit.sv checkers/bzt_wbuf_rules.sv wbuf.sv
boundenv: read_slang -D SYNTHESIS -D FORMAL -D BOUND -D WBUF_BOUND=40 -D ENV_LATENCY=6 -D ENV_STALL=0 -D COVER_DEPTH=47 -I rtl -I checkers --top bzt_wbuf_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_wbuf_track.sv rtl/bzt_wbuf_poison.sv rtl/bzt_wbuf.sv checkers/bzt_held_limit.sv checkers/bzt_wbuf_rules.sv wbuf.sv
prep -top bzt_wbuf_formal
reach: chformal -assert -remove
reach: chformal -cover -remove bzt_wbuf_formal/* bzt_wbuf_formal/FullDepth %d
bound: chformal -assert -remove bzt_wbuf_formal/* bzt_wbuf_formal/u_wbuf.u_rules.WbufHeldInLimit %d
prove: chformal -assert -remove bzt_wbuf_formal/u_wbuf.u_rules.WbufHeldInLimit

[files]
rtl ../rtl
checkers ../dv/checkers
wbuf.sv
