-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_add.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_ada_norm.sv
rtl/bzt_ada_scale.sv
