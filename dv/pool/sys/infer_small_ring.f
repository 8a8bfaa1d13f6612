+define+BZT_POOL_SYS_SMALL_RING
-f dv/pool/sys/infer.f
