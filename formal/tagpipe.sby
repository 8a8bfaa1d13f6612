[tasks]
check
prove
cover

[options]
check: mode bmc
check: depth 18
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
check: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D COVER_DEPTH=24 -I rtl -I checkers --top bzt_tagpipe_formal rtl/bzt_pkg.sv rtl/bzt_ram_sp.sv rtl/bzt_tagpipe_victim.sv rtl/bzt_tagpipe.sv checkers/bzt_tagpipe_rules.sv tagpipe.sv
prep -top bzt_tagpipe_formal

[files]
rtl ../rtl
checkers ../dv/checkers
tagpipe.sv
