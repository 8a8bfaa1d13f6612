-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_pool_out.sv
dv/pool/out/tb_pool_out.sv
