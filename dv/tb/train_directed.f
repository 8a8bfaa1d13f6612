-f dv/tb/train.f
-Idv/tb
dv/tb/tb_data_errors.sv
dv/tb/tb_corner_wb_update.sv
dv/tb/tb_corner_way_mask.sv
dv/tb/tb_corner_fill_merge.sv
dv/tb/tb_corner_flush_updates.sv
dv/tb/tb_review_impl.sv
dv/tb/tb_review_wbfwd_error.sv
dv/tb/tb_review_wbfwd_retired.sv
dv/tb/tb_review_wbfwd_order.sv
