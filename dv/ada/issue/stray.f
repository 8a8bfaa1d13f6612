-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/bzt_reg_slice.sv
rtl/bzt_ada_rsp.sv
dv/ada/issue/tb_ada_rsp_stray.sv
