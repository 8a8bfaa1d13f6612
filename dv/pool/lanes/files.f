-Irtl
rtl/bzt_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_pool_mul.sv
rtl/bzt_pool_narrow.sv
dv/pool/lanes/tb_pool_lanes.sv
