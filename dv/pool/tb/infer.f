-f rtl/bzt_pool_infer.f
+define+BZT_POOL_INFER
-f dv/pool/tb/bench.f
