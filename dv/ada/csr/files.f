-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/bzt_apb_port.sv
rtl/bzt_ada_csr.sv
dv/ada/csr/tb_ada_csr.sv
dv/ada/csr/tb_ada_csr_layout.sv
