-f rtl/bzt_pool_infer.f
+define+BZT_POOL_INFER
+define+BZT_LAYOUT
-f dv/pool/tb/bench.f
