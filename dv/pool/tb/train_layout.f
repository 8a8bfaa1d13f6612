-f rtl/bzt_pool_train.f
-Idv/checkers
dv/checkers/bzt_pool_grad_rules.sv
dv/checkers/bzt_pool_grad_bind.sv
+define+BZT_LAYOUT
-f dv/pool/tb/bench.f
