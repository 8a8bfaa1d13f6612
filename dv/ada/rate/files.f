-f rtl/bzt_ada_rate.f
rtl/bzt_pkg.sv
rtl/bzt_ada_pkg.sv
dv/ada/rate/tb_ada_rate.sv
