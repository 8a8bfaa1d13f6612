-Irtl
-Idv/tb
+define+BZT_LAYOUT
+define+BZT_NETLIST
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_apb.sv
dv/pool/model/bzt_pool_ref_pkg.sv
dv/pool/tb/bzt_pool_server.sv
dv/pool/tb/tb_pool_top.sv
dv/pool/tb/tb_pool_rows.sv
dv/pool/tb/tb_pool_gate_reset.sv
