-f dv/tb/train.f
-Idv/tb
dv/tb/tb_data_errors.sv
