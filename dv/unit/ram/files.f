-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
dv/unit/ram/tb_ram_sp.sv
