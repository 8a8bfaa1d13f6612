-Irtl
+define+BZT_LAYOUT
+define+BZT_INFER
rtl/bzt_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
dv/tb/tb_gate_reset.sv
