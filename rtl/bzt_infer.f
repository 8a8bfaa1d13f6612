-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_quota.sv
