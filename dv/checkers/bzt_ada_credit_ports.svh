// Adagrad response credit rules port connections

    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tenant_i         (tenant_i),
    .host_rsp_credit_i(host_rsp_credit_i),
    .row_rsp_credit_o (row_rsp_credit_o),
    .row_req_valid_o  (row_req_valid_o),
    .req_room         (req_room),
    .send             (send),
    .own_take         (own_take),
    .rsp_credits_q    (rsp_credits_q)
