-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_reg_slice.sv
rtl/bzt_pool_issue.sv
dv/pool/issue/tb_pool_issue.sv
dv/pool/issue/tb_pool_issue_layout.sv
dv/pool/issue/tb_pool_issue_infer.sv
