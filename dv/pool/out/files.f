-Irtl
rtl/bzt_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_pool_narrow.sv
rtl/bzt_pool_out.sv
dv/pool/out/tb_pool_out.sv
