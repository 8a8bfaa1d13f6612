+define+BZT_TAGPIPE_FREE_SETS
-Irtl
-Idv/checkers
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_tagpipe_victim.sv
rtl/bzt_tagpipe.sv
dv/checkers/bzt_tagpipe_rules.sv
dv/checkers/bzt_tagpipe_bind.sv
dv/unit/tagpipe/tb_tagpipe.sv
