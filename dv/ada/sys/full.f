+define+BZT_ADA_SYS_FULL
-f dv/ada/sys/files.f
