[tasks]
check rules
cover rules
bound boundenv
boundcover boundenv
reach boundenv
prove rules
lookup lookupenv
lookupcover lookupenv

[options]
check: mode bmc
check: depth 24
cover: mode cover
cover: depth 24
cover: vcd off
bound: mode bmc
bound: depth 58
boundcover: mode cover
boundcover: depth 58
boundcover: vcd off
reach: mode cover
reach: depth 58
reach: vcd off
prove: mode prove
prove: depth 8
lookup: mode prove
lookup: depth 8
lookupcover: mode cover
lookupcover: depth 24
lookupcover: vcd off

[engines]
check: abc bmc3
cover: smtbmc bitwuzla
bound: abc bmc3
boundcover: smtbmc yices
reach: smtbmc yices
prove: smtbmc bitwuzla
lookup: smtbmc bitwuzla
lookupcover: smtbmc bitwuzla

[script]
rules: read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr_fill.sv rtl/bzt_mshr.sv checkers/bzt_held_limit.sv checkers/bzt_mshr_rules.sv mshr.sv
lookupenv: read_slang -D SYNTHESIS -D FORMAL -D LOOKUP_ONLY -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr_fill.sv rtl/bzt_mshr.sv checkers/bzt_held_limit.sv checkers/bzt_mshr_rules.sv mshr.sv
boundenv: read_slang -D SYNTHESIS -D FORMAL -D BOUND -D MSHR_BOUND=48 -D ENV_LATENCY=6 -D ENV_STALL=0 -D COVER_DEPTH=58 -I rtl -I checkers --top bzt_mshr_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_quota.sv rtl/bzt_mshr_rr.sv rtl/bzt_mshr_buffer.sv rtl/bzt_mshr_replay.sv rtl/bzt_mshr_fill.sv rtl/bzt_mshr.sv checkers/bzt_held_limit.sv checkers/bzt_mshr_rules.sv mshr.sv
prep -top bzt_mshr_formal
reach: chformal -assert -remove
reach: chformal -cover -remove bzt_mshr_formal/* bzt_mshr_formal/FullDepth %d
bound: chformal -assert -remove bzt_mshr_formal/* bzt_mshr_formal/u_mshr.u_rules.MshrHeldInLimit %d
prove: chformal -assert -remove bzt_mshr_formal/u_mshr.u_rules.MshrHeldInLimit bzt_mshr_formal/u_mshr.u_rules.MshrNoReadBeforeWriteDone bzt_mshr_formal/TakenErrorCurrent bzt_mshr_formal/NoErrorAfterTaken bzt_mshr_formal/u_mshr.u_rules.MshrAnswersInKeyOrder bzt_mshr_formal/u_mshr.u_rules.MshrNewerOfKeyHeld bzt_mshr_formal/u_mshr.u_rules.MshrSelectedNotHeld
lookup: chformal -assert -remove bzt_mshr_formal/u_mshr.u_rules.MshrHeldInLimit bzt_mshr_formal/u_mshr.u_rules.MshrAnswersInKeyOrder bzt_mshr_formal/u_mshr.u_rules.MshrNewerOfKeyHeld bzt_mshr_formal/u_mshr.u_rules.MshrSelectedNotHeld

[files]
rtl ../rtl
checkers ../dv/checkers
mshr.sv
