-Irtl
+define+BZT_LAYOUT
rtl/bzt_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_gradacc_add.sv
rtl/bzt_pool_mul.sv
rtl/bzt_pool_narrow.sv
rtl/bzt_pool_rob.sv
rtl/bzt_pool_mac.sv
rtl/bzt_pool_out.sv
dv/pool/chain/tb_pool_chain.sv
