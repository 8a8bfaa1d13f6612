-Irtl
+define+BZT_LAYOUT
rtl/bzt_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_gradacc_add.sv
rtl/bzt_pool_mul.sv
rtl/bzt_pool_narrow.sv
rtl/bzt_pool_rob.sv
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
rtl/bzt_pool_mac.sv
rtl/bzt_pool_out.sv
dv/pool/unit_c/tb_pool_chain.sv
