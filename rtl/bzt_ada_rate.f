-Irtl
rtl/bzt_fp_pkg.sv
rtl/bzt_fp_add.sv
rtl/bzt_ada_rate.sv
