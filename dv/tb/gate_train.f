-Irtl
-Idv/tb
+define+BZT_LAYOUT
+define+BZT_NETLIST
rtl/bzt_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_axi_mem.sv
dv/tb/bzt_host.sv
dv/tb/bzt_host_port.sv
dv/tb/bzt_apb.sv
dv/tb/tb_top.sv
dv/tb/tb_rows.sv
dv/tb/tb_gate_reset.sv
