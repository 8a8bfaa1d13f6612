-Irtl
-Idv/checkers
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_quota.sv
rtl/bzt_mshr_rr.sv
rtl/bzt_mshr_buffer.sv
rtl/bzt_mshr_replay.sv
rtl/bzt_mshr_fill.sv
rtl/bzt_mshr.sv
dv/checkers/bzt_held_limit.sv
dv/checkers/bzt_mshr_rules.sv
dv/checkers/bzt_mshr_bind.sv
dv/unit/mshr/tb_mshr.sv
dv/unit/mshr/tb_mshr_infer.sv
dv/unit/mshr/tb_mshr_replay.sv
