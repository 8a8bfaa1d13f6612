-Idv/tb
dv/model/bzt_ref_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_axi_mem.sv
dv/tb/bzt_apb.sv
dv/pool/model/bzt_pool_ref_pkg.sv
