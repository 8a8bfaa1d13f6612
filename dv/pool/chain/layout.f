-Irtl
+define+BZT_LAYOUT
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_fp_add.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_pool_rob.sv
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
rtl/bzt_pool_mac.sv
rtl/bzt_pool_out.sv
dv/pool/chain/tb_pool_chain.sv
