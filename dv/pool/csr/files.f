-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_apb_port.sv
rtl/bzt_pool_csr.sv
dv/pool/csr/tb_pool_csr.sv
dv/pool/csr/tb_pool_csr_infer.sv
