+define+BZT_POOL_SYS_FULL
-f dv/pool/sys/infer.f
