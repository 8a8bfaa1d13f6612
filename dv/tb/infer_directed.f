-f dv/tb/infer.f
-Idv/tb
dv/tb/tb_data_errors.sv
