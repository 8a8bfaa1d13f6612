-f rtl/bzt_train.f
rtl/bzt_pool_pkg.sv
rtl/bzt_ada_pkg.sv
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
rtl/bzt_ada_csr.sv
rtl/bzt_ada_intake_buffer.sv
rtl/bzt_ada_intake.sv
rtl/bzt_ada_norm.sv
rtl/bzt_ada_state.sv
rtl/bzt_ada_rate.sv
rtl/bzt_ada_scale.sv
rtl/bzt_ada_issue.sv
rtl/bzt_ada_rsp.sv
rtl/bzt_ada_core.sv
rtl/bzt_ada_top.sv
-Idv/checkers
dv/checkers/bzt_tagpipe_rules.sv
dv/checkers/bzt_tagpipe_bind.sv
dv/checkers/bzt_held_limit.sv
dv/checkers/bzt_mshr_rules.sv
dv/checkers/bzt_mshr_bind.sv
dv/checkers/bzt_wbuf_rules.sv
dv/checkers/bzt_wbuf_bind.sv
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
dv/checkers/bzt_pool_grad_rules.sv
dv/checkers/bzt_pool_grad_bind.sv
-Idv/tb
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_axi_mem.sv
dv/tb/bzt_apb.sv
dv/pool/model/bzt_pool_ref_pkg.sv
dv/ada/sys/tb_ada_sys.sv
