-f rtl/bzt_pool_train.f
-Idv/pool/review
dv/pool/review/tb_pool_review_p1.sv
dv/pool/review/tb_pool_review_p2.sv
dv/pool/review/tb_pool_review_p3.sv
dv/pool/review/tb_pool_review_p4.sv
dv/pool/review/tb_pool_review_p5_engine.sv
