-f dv/pool/sys/chain.f
-f dv/pool/sys/bench.f
dv/pool/sys/tb_pool_sys.sv
dv/pool/sys/tb_pool_sys_train.sv
