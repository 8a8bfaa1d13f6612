-Irtl
rtl/bzt_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_gradacc_add.sv
rtl/bzt_pool_mul.sv
rtl/bzt_pool_narrow.sv
rtl/bzt_pool_scale.sv
rtl/bzt_pool_mac.sv
dv/pool/review/tb_pool_review_p5.sv
