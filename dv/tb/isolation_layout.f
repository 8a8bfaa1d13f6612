-f dv/tb/train_layout.f
dv/model/bzt_sketch_ref_pkg.sv
dv/tb/bzt_tenant_monitor.sv
+incdir+dv/tb
dv/tb/tb_iso_admission.sv
dv/tb/tb_iso_quota.sv
dv/tb/tb_iso_stall.sv
dv/tb/tb_iso_wbfull.sv
dv/tb/tb_iso_counters.sv
dv/tb/tb_iso_reprogram.sv
dv/tb/tb_iso_hit_miss.sv
