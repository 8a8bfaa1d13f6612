-f dv/tb/train_layout.f
-Idv/tb
dv/tb/tb_data_errors.sv
