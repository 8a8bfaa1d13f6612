-Irtl
rtl/bzt_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_pool_mul.sv
rtl/bzt_pool_narrow.sv
rtl/bzt_pool_scale.sv
dv/pool/scale/tb_pool_scale.sv
