-Idv/tb
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_apb.sv
dv/pool/model/bzt_pool_ref_pkg.sv
dv/pool/tb/bzt_pool_server.sv
dv/pool/tb/tb_pool_top.sv
dv/pool/tb/tb_pool_rows.sv
dv/pool/tb/tb_pool_stress.sv
dv/pool/tb/tb_pool_reset.sv
dv/pool/tb/tb_pool_first_cycle.sv
dv/pool/tb/tb_pool_tenant_cut.sv
dv/pool/tb/tb_pool_grad_between.sv
dv/pool/tb/tb_pool_perf_fwd.sv
dv/pool/tb/tb_pool_perf_bwd.sv
dv/pool/tb/tb_pool_latency.sv
dv/pool/tb/tb_pool_perf_bags.sv
