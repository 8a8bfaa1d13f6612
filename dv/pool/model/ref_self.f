rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
dv/pool/model/bzt_pool_ref_pkg.sv
dv/pool/model/tb_pool_ref_self.sv
