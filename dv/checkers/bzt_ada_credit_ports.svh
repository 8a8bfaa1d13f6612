// Adagrad response credit rules port connections

    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tenant_i         (tenant_i),
    .host_rsp_credit_i(host_rsp_credit_i),
    .row_rsp_credit_o (row_rsp_credit_o),
    .own_o            (own_o),
    .send             (send),
    .own_take         (own_take),
    .rsp_counts_q     (rsp_counts_q)
