-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/bzt_reg_slice.sv
rtl/bzt_ada_issue.sv
rtl/bzt_ada_rsp.sv
-Idv/checkers
dv/checkers/bzt_ada_credit_rules.sv
dv/checkers/bzt_ada_credit_bind.sv
dv/ada/issue/tb_ada_issue.sv
