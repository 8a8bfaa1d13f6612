// Gradient row buffer rules port connections

    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .grad_tvalid_i (grad_tvalid_i),
    .grad_tready_o (grad_tready_o),
    .grad_tdata_i  (grad_tdata_i),
    .update_done_i (update_done_i),
    .bag_done_i    (bag_done_i),
    .grad_present_o(grad_present_o),
    .grad_rd_i     (grad_rd_i),
    .grad_data_o   (grad_data_o),
    .grad_release_i(grad_release_i),
    .grad_rows_o   (grad_rows_o),
    .row_free      (row_free),
    .head_q        (head_q)
