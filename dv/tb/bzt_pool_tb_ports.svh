// Port connections of the pooling engine tops

`ifndef BZT_POOL_TB_PORTS_SVH
`define BZT_POOL_TB_PORTS_SVH

`define BZT_POOL_PORTS_FORWARD \
    .clk_i        (clk), \
    .rst_ni       (rst_n), \
    .idx_tvalid_i (idx_tvalid), \
    .idx_tready_o (idx_tready), \
    .idx_tdata_i  (idx_tdata), \
    .idx_tlast_i  (idx_tlast), \
    .out_tvalid_o (out_tvalid), \
    .out_tready_i (out_tready), \
    .out_tdata_o  (out_tdata), \
    .out_tlast_o  (out_tlast), \
    .out_tuser_o  (out_tuser), \
    .req_valid_o  (req_valid), \
    .req_ready_i  (req_ready), \
    .req_tenant_o (req_tenant), \
    .req_table_o  (req_table), \
    .req_row_o    (req_row), \
    .req_tag_o    (req_tag), \
    .req_credit_i (req_credit), \
    .rsp_tvalid_i (rsp_tvalid), \
    .rsp_tready_o (rsp_tready), \
    .rsp_tdata_i  (rsp_tdata), \
    .rsp_tid_i    (rsp_tid), \
    .rsp_tlast_i  (rsp_tlast), \
    .rsp_tuser_i  (rsp_tuser), \
    .rsp_credit_o (rsp_credit), \
    .psel_i       (psel), \
    .penable_i    (penable), \
    .pwrite_i     (pwrite), \
    .paddr_i      (paddr), \
    .pwdata_i     (pwdata), \
    .pstrb_i      (pstrb), \
    .pprot_i      (pprot), \
    .pready_o     (pready), \
    .prdata_o     (prdata), \
    .pslverr_o    (pslverr), \
    .irq_o        (irq)

`define BZT_POOL_PORTS_BACKWARD \
    .grad_tvalid_i(grad_tvalid), \
    .grad_tready_o(grad_tready), \
    .grad_tdata_i (grad_tdata), \
    .grad_tlast_i (grad_tlast), \
    .req_opcode_o (req_opcode), \
    .pay_tvalid_o (pay_tvalid), \
    .pay_tready_i (pay_tready), \
    .pay_tdata_o  (pay_tdata), \
    .pay_tid_o    (pay_tid), \
    .pay_tlast_o  (pay_tlast), \
    .pay_credit_i (pay_credit)

`define BZT_POOL_PORTS_INFER_TOP `BZT_POOL_PORTS_FORWARD

`define BZT_POOL_PORTS_TRAIN_TOP `BZT_POOL_PORTS_FORWARD, `BZT_POOL_PORTS_BACKWARD

`endif
