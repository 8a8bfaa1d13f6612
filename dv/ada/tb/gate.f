-Irtl
-Idv/tb
+define+BZT_LAYOUT
+define+BZT_NETLIST
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_64x256.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_apb.sv
dv/pool/model/bzt_pool_ref_pkg.sv
dv/pool/tb/bzt_pool_server.sv
dv/ada/model/bzt_ada_ref_pkg.sv
dv/ada/tb/bzt_ada_tb_pkg.sv
dv/ada/tb/bzt_ada_host.sv
dv/ada/tb/tb_ada_top.sv
dv/ada/tb/tb_ada_rows.sv
dv/ada/tb/tb_ada_reset.sv
dv/ada/tb/tb_ada_gate_reset.sv
