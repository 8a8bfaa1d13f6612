-f rtl/bzt_ada.f
-Idv/tb
-Idv/checkers
dv/checkers/bzt_ada_state_rules.sv
dv/checkers/bzt_ada_state_bind.sv
dv/checkers/bzt_ada_credit_rules.sv
dv/checkers/bzt_ada_credit_bind.sv
dv/ada/model/bzt_ada_ref_pkg.sv
dv/ada/tb/tb_ada_smoke.sv
dv/ada/tb/tb_ada_smoke_full.sv
