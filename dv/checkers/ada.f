-Idv/checkers
dv/checkers/bzt_ada_state_rules.sv
dv/checkers/bzt_ada_state_bind.sv
dv/checkers/bzt_ada_credit_rules.sv
dv/checkers/bzt_ada_credit_bind.sv
