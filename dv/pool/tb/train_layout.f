-f rtl/bzt_pool_train.f
+define+BZT_LAYOUT
-f dv/pool/tb/bench.f
