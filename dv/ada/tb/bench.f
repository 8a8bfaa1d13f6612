-Idv/tb
-f dv/checkers/ada.f
rtl/bzt_pool_pkg.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_apb.sv
dv/pool/model/bzt_pool_ref_pkg.sv
dv/pool/tb/bzt_pool_server.sv
dv/ada/model/bzt_ada_ref_pkg.sv
dv/ada/tb/bzt_ada_tb_pkg.sv
dv/ada/tb/bzt_ada_backdoor.sv
dv/ada/tb/bzt_ada_host.sv
dv/ada/tb/tb_ada_top.sv
dv/ada/tb/tb_ada_rows.sv
dv/ada/tb/tb_ada_stress.sv
dv/ada/tb/tb_ada_fence.sv
dv/ada/tb/tb_ada_reset.sv
dv/ada/tb/tb_ada_perf.sv
dv/ada/tb/tb_ada_rsp_credits.sv
dv/ada/tb/tb_ada_credit_surplus.sv
