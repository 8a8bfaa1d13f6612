-f rtl/bzt_train.f
rtl/bzt_pool_pkg.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_pool_csr.sv
rtl/bzt_pool_cmd_grad.sv
rtl/bzt_pool_cmd.sv
rtl/bzt_pool_issue.sv
rtl/bzt_pool_scale.sv
rtl/bzt_pool_rob.sv
rtl/bzt_pool_mac.sv
rtl/bzt_pool_out.sv
rtl/bzt_pool_core.sv
rtl/bzt_pool_train_top.sv
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
dv/checkers/bzt_pool_grad_rules.sv
dv/checkers/bzt_pool_grad_bind.sv
