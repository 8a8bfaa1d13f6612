-Irtl
-Idv/tb
+define+BZT_NETLIST
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_64x256.sv
dv/ada/model/bzt_ada_ref_pkg.sv
dv/ada/tb/tb_ada_smoke.sv
dv/ada/tb/tb_ada_gate_reset.sv
