-f rtl/bzt_pool_infer.f
-Idv/checkers
dv/checkers/bzt_pool_rob_rules.sv
dv/checkers/bzt_pool_rob_bind.sv
-Idv/pool/review
+define+POOL_INFER
dv/pool/review/tb_pool_review_p2.sv
dv/pool/review/tb_pool_review_p3.sv
dv/pool/review/tb_pool_review_p4.sv
dv/pool/review/tb_pool_review_p5_engine.sv
