+define+BZT_TRAIN_DUT=bzt_stub_train
-Irtl
-Idv/tb
rtl/bzt_pkg.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_axi_mem.sv
dv/tb/bzt_host.sv
dv/tb/bzt_host_port.sv
dv/tb/bzt_apb.sv
dv/tb/bzt_stub_train.sv
dv/tb/tb_top.sv
dv/tb/tb_rows.sv
dv/tb/tb_review_rmw.sv
dv/tb/tb_review_wbread.sv
dv/tb/tb_review_fillbuf.sv
dv/tb/tb_perf_hit.sv
dv/tb/tb_perf_miss.sv
dv/tb/tb_shares.sv
dv/tb/tb_maint.sv
dv/tb/tb_decerr.sv
dv/tb/tb_fill_error.sv
dv/tb/tb_reset.sv
dv/tb/tb_trace.sv
dv/tb/tb_model_cases.sv
dv/tb/tb_review_victim.sv
