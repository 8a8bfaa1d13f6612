-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_tagpipe_victim.sv
rtl/bzt_tagpipe.sv
dv/unit/tagpipe/tb_tagpipe.sv
