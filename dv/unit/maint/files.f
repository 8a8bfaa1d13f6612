-Irtl
rtl/bzt_pkg.sv
rtl/bzt_maint.sv
dv/unit/maint/tb_maint.sv
