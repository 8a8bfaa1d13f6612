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

`define BZT_PORTS_APB \
    .psel_i         (psel), \
    .penable_i      (penable), \
    .pwrite_i       (pwrite), \
    .paddr_i        (paddr), \
    .pwdata_i       (pwdata), \
    .pstrb_i        (pstrb), \
    .pprot_i        (pprot), \
    .pready_o       (pready), \
    .prdata_o       (prdata), \
    .pslverr_o      (pslverr)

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

`endif
