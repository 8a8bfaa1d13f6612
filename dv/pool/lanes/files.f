-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_narrow.sv
dv/pool/lanes/tb_pool_lanes.sv
