-f rtl/bzt_infer.f
rtl/bzt_fp_pkg.sv
rtl/bzt_fp_add.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_pool_csr.sv
rtl/bzt_pool_cmd.sv
rtl/bzt_pool_issue.sv
rtl/bzt_pool_rob.sv
rtl/bzt_pool_mac.sv
rtl/bzt_pool_out.sv
rtl/bzt_pool_core.sv
rtl/bzt_pool_infer_top.sv
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
+define+BZT_POOL_SYS_INFER
-f dv/pool/sys/bench.f
dv/pool/sys/tb_pool_sys.sv
dv/pool/sys/tb_pool_sys_infer.sv
