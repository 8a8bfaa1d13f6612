-f rtl/bzt_infer.f
+define+BZT_LAYOUT
+define+BZT_INFER
-Idv/checkers
-Idv/tb
dv/checkers/bzt_tagpipe_rules.sv
dv/checkers/bzt_tagpipe_bind.sv
dv/checkers/bzt_held_limit.sv
dv/checkers/bzt_mshr_rules.sv
dv/checkers/bzt_mshr_bind.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_axi_mem.sv
dv/tb/bzt_host.sv
dv/tb/bzt_host_port.sv
dv/tb/bzt_apb.sv
dv/tb/tb_top.sv
dv/tb/tb_infer_lookup.sv
dv/tb/tb_stress.sv
