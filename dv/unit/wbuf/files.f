-Irtl
-Idv/checkers
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_quota.sv
rtl/bzt_wbuf_track.sv
rtl/bzt_wbuf_poison.sv
rtl/bzt_wbuf.sv
dv/checkers/bzt_held_limit.sv
dv/checkers/bzt_wbuf_rules.sv
dv/checkers/bzt_wbuf_bind.sv
dv/unit/wbuf/tb_wbuf.sv
dv/unit/wbuf/tb_wbuf_full.sv
