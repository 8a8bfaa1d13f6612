-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_reg_slice.sv
rtl/bzt_fp_add.sv
rtl/bzt_fp_mul.sv
rtl/bzt_fp_narrow.sv
rtl/bzt_secded_enc.sv
rtl/bzt_secded_dec.sv
rtl/bzt_apb_port.sv
rtl/bzt_ada_csr.sv
rtl/bzt_ada_intake_buffer.sv
rtl/bzt_ada_intake.sv
rtl/bzt_ada_norm.sv
rtl/bzt_ada_state.sv
rtl/bzt_ada_rate.sv
rtl/bzt_ada_scale.sv
rtl/bzt_ada_issue.sv
rtl/bzt_ada_rsp.sv
rtl/bzt_ada_core.sv
rtl/bzt_ada_top.sv
