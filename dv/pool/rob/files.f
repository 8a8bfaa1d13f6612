-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_pool_rob.sv
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
dv/pool/rob/tb_pool_rob.sv
