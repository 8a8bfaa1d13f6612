-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_fp_add.sv
rtl/bzt_gradacc.sv
dv/unit/gradacc/tb_gradacc.sv
