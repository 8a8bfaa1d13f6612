-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_reg_slice.sv
rtl/bzt_fp_add.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_apb_port.sv
rtl/bzt_pool_csr.sv
rtl/bzt_pool_cmd.sv
rtl/bzt_pool_issue.sv
rtl/bzt_pool_rob.sv
rtl/bzt_pool_mac.sv
rtl/bzt_pool_out.sv
rtl/bzt_pool_core.sv
rtl/bzt_pool_infer_top.sv
