// Port connections of the tops and the harness models

`ifndef BZT_TB_PORTS_SVH
`define BZT_TB_PORTS_SVH

`define BZT_PORTS_REQUEST \
    .req_valid_i    (req_valid), \
    .req_tenant_i   (req_tenant), \
    .req_table_i    (req_table), \
    .req_row_i      (req_row), \
    .req_tag_i      (req_tag), \
    .req_credit_o   (req_credit)

`define BZT_PORTS_UPDATE \
    .req_opcode_i   (req_opcode), \
    .pay_tvalid_i   (pay_tvalid), \
    .pay_tready_o   (pay_tready), \
    .pay_tdata_i    (pay_tdata), \
    .pay_tid_i      (pay_tid), \
    .pay_tlast_i    (pay_tlast), \
    .pay_credit_o   (pay_credit)

`define BZT_PORTS_RESPONSE \
    .rsp_tvalid_o   (rsp_tvalid), \
    .rsp_tready_i   (rsp_tready), \
    .rsp_tdata_o    (rsp_tdata), \
    .rsp_tid_o      (rsp_tid), \
    .rsp_tlast_o    (rsp_tlast), \
    .rsp_tuser_o    (rsp_tuser), \
    .rsp_credit_i   (rsp_credit)

`define BZT_PORTS_AXI_READ \
    .m_axi_arvalid_o(arvalid), \
    .m_axi_arready_i(arready), \
    .m_axi_arid_o   (arid), \
    .m_axi_araddr_o (araddr), \
    .m_axi_arlen_o  (arlen), \
    .m_axi_arsize_o (arsize), \
    .m_axi_arburst_o(arburst), \
    .m_axi_arcache_o(arcache), \
    .m_axi_arprot_o (arprot), \
    .m_axi_rvalid_i (rvalid), \
    .m_axi_rready_o (rready), \
    .m_axi_rid_i    (rid), \
    .m_axi_rdata_i  (rdata), \
    .m_axi_rresp_i  (rresp), \
    .m_axi_rlast_i  (rlast)

`define BZT_PORTS_AXI_WRITE \
    .m_axi_awvalid_o(awvalid), \
    .m_axi_awready_i(awready), \
    .m_axi_awid_o   (awid), \
    .m_axi_awaddr_o (awaddr), \
    .m_axi_awlen_o  (awlen), \
    .m_axi_awsize_o (awsize), \
    .m_axi_awburst_o(awburst), \
    .m_axi_awcache_o(awcache), \
    .m_axi_awprot_o (awprot), \
    .m_axi_wvalid_o (wvalid), \
    .m_axi_wready_i (wready), \
    .m_axi_wdata_o  (wdata), \
    .m_axi_wstrb_o  (wstrb), \
    .m_axi_wlast_o  (wlast), \
    .m_axi_bvalid_i (bvalid), \
    .m_axi_bready_o (bready), \
    .m_axi_bid_i    (bid), \
    .m_axi_bresp_i  (bresp)

// APB ports on signals named with a prefix, which may be empty
`define BZT_PORTS_APB_OF(prefix) \
    .psel_i         (prefix``psel), \
    .penable_i      (prefix``penable), \
    .pwrite_i       (prefix``pwrite), \
    .paddr_i        (prefix``paddr), \
    .pwdata_i       (prefix``pwdata), \
    .pstrb_i        (prefix``pstrb), \
    .pprot_i        (prefix``pprot), \
    .pready_o       (prefix``pready), \
    .prdata_o       (prefix``prdata), \
    .pslverr_o      (prefix``pslverr)

`define BZT_PORTS_APB `BZT_PORTS_APB_OF()

`define BZT_PORTS_TRAIN_TOP \
    .clk_i          (clk), \
    .rst_ni         (rst_n), \
    `BZT_PORTS_REQUEST, \
    `BZT_PORTS_UPDATE, \
    `BZT_PORTS_RESPONSE, \
    `BZT_PORTS_AXI_READ, \
    `BZT_PORTS_AXI_WRITE, \
    `BZT_PORTS_APB, \
    .irq_o          (irq)

`define BZT_PORTS_INFER_TOP \
    .clk_i          (clk), \
    .rst_ni         (rst_n), \
    `BZT_PORTS_REQUEST, \
    `BZT_PORTS_RESPONSE, \
    `BZT_PORTS_AXI_READ, \
    `BZT_PORTS_APB, \
    .irq_o          (irq)

// Pooling engine tops. The row port is the cache's host port seen from the
// engine, and req_ready_i is left to the harness, because the cache has no
// request ready and a harness on the cache ties it high.
`define BZT_POOL_PORTS_INDEX \
    .idx_tvalid_i   (idx_tvalid), \
    .idx_tready_o   (idx_tready), \
    .idx_tdata_i    (idx_tdata), \
    .idx_tlast_i    (idx_tlast)

`define BZT_POOL_PORTS_GRADIENT \
    .grad_tvalid_i  (grad_tvalid), \
    .grad_tready_o  (grad_tready), \
    .grad_tdata_i   (grad_tdata), \
    .grad_tlast_i   (grad_tlast)

`define BZT_POOL_PORTS_OUTPUT \
    .out_tvalid_o   (out_tvalid), \
    .out_tready_i   (out_tready), \
    .out_tdata_o    (out_tdata), \
    .out_tlast_o    (out_tlast), \
    .out_tuser_o    (out_tuser)

`define BZT_POOL_PORTS_ROW_REQUEST \
    .req_valid_o    (req_valid), \
    .req_tenant_o   (req_tenant), \
    .req_table_o    (req_table), \
    .req_row_o      (req_row), \
    .req_tag_o      (req_tag), \
    .req_credit_i   (req_credit)

`define BZT_POOL_PORTS_ROW_UPDATE \
    .req_opcode_o   (req_opcode), \
    .pay_tvalid_o   (pay_tvalid), \
    .pay_tready_i   (pay_tready), \
    .pay_tdata_o    (pay_tdata), \
    .pay_tid_o      (pay_tid), \
    .pay_tlast_o    (pay_tlast), \
    .pay_credit_i   (pay_credit)

`define BZT_POOL_PORTS_ROW_RESPONSE \
    .rsp_tvalid_i   (rsp_tvalid), \
    .rsp_tready_o   (rsp_tready), \
    .rsp_tdata_i    (rsp_tdata), \
    .rsp_tid_i      (rsp_tid), \
    .rsp_tlast_i    (rsp_tlast), \
    .rsp_tuser_i    (rsp_tuser), \
    .rsp_credit_o   (rsp_credit)

// Engine tops with their registers and interrupt on prefixed signals
`define BZT_POOL_PORTS_TRAIN_TOP(prefix) \
    .clk_i          (clk), \
    .rst_ni         (rst_n), \
    `BZT_POOL_PORTS_INDEX, \
    `BZT_POOL_PORTS_GRADIENT, \
    `BZT_POOL_PORTS_OUTPUT, \
    `BZT_POOL_PORTS_ROW_REQUEST, \
    `BZT_POOL_PORTS_ROW_UPDATE, \
    `BZT_POOL_PORTS_ROW_RESPONSE, \
    `BZT_PORTS_APB_OF(prefix), \
    .irq_o          (prefix``irq)

`define BZT_POOL_PORTS_INFER_TOP(prefix) \
    .clk_i          (clk), \
    .rst_ni         (rst_n), \
    `BZT_POOL_PORTS_INDEX, \
    `BZT_POOL_PORTS_OUTPUT, \
    `BZT_POOL_PORTS_ROW_REQUEST, \
    `BZT_POOL_PORTS_ROW_RESPONSE, \
    `BZT_PORTS_APB_OF(prefix), \
    .irq_o          (prefix``irq)

`endif
