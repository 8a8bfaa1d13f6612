-f rtl/bzt_ada_intake.f
dv/ada/intake/tb_ada_intake.sv
