-f rtl/bzt_pool_train.f
-f dv/pool/tb/bench.f
