-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
dv/ada/model/bzt_ada_ref_pkg.sv
dv/ada/model/tb_ada_ref_self.sv
