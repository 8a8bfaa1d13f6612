// Port connections and signals of the tops and the harness models

`ifndef BZT_TB_PORTS_SVH
`define BZT_TB_PORTS_SVH

// Host port groups of the cache, with a prefix on the port names and one on the
// signals, either of which may be empty
`define BZT_PORTS_REQUEST_AT(port, signal) \
    .port``req_valid_i    (signal``req_valid), \
    .port``req_tenant_i   (signal``req_tenant), \
    .port``req_table_i    (signal``req_table), \
    .port``req_row_i      (signal``req_row), \
    .port``req_tag_i      (signal``req_tag), \
    .port``req_credit_o   (signal``req_credit)

`define BZT_PORTS_UPDATE_AT(port, signal) \
    .port``req_opcode_i   (signal``req_opcode), \
    .port``pay_tvalid_i   (signal``pay_tvalid), \
    .port``pay_tready_o   (signal``pay_tready), \
    .port``pay_tdata_i    (signal``pay_tdata), \
    .port``pay_tid_i      (signal``pay_tid), \
    .port``pay_tlast_i    (signal``pay_tlast), \
    .port``pay_credit_o   (signal``pay_credit)

`define BZT_PORTS_RESPONSE_AT(port, signal) \
    .port``rsp_tvalid_o   (signal``rsp_tvalid), \
    .port``rsp_tready_i   (signal``rsp_tready), \
    .port``rsp_tdata_o    (signal``rsp_tdata), \
    .port``rsp_tid_o      (signal``rsp_tid), \
    .port``rsp_tlast_o    (signal``rsp_tlast), \
    .port``rsp_tuser_o    (signal``rsp_tuser), \
    .port``rsp_credit_i   (signal``rsp_credit)

`define BZT_PORTS_REQUEST `BZT_PORTS_REQUEST_AT(, )
`define BZT_PORTS_UPDATE `BZT_PORTS_UPDATE_AT(, )
`define BZT_PORTS_RESPONSE `BZT_PORTS_RESPONSE_AT(, )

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

// Training top with its host port on signals named with a prefix
`define BZT_PORTS_TRAIN_TOP_OF(prefix) \
    .clk_i          (clk), \
    .rst_ni         (rst_n), \
    `BZT_PORTS_REQUEST_AT(, prefix), \
    `BZT_PORTS_UPDATE_AT(, prefix), \
    `BZT_PORTS_RESPONSE_AT(, prefix), \
    `BZT_PORTS_AXI_READ, \
    `BZT_PORTS_AXI_WRITE, \
    `BZT_PORTS_APB, \
    .irq_o          (irq)

`define BZT_PORTS_TRAIN_TOP `BZT_PORTS_TRAIN_TOP_OF()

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

// Row port groups, with a prefix on the port names and one on the signals
`define BZT_POOL_PORTS_ROW_REQUEST_AT(port, signal) \
    .port``req_valid_o    (signal``req_valid), \
    .port``req_tenant_o   (signal``req_tenant), \
    .port``req_table_o    (signal``req_table), \
    .port``req_row_o      (signal``req_row), \
    .port``req_tag_o      (signal``req_tag), \
    .port``req_credit_i   (signal``req_credit)

`define BZT_POOL_PORTS_ROW_UPDATE_AT(port, signal) \
    .port``req_opcode_o   (signal``req_opcode), \
    .port``pay_tvalid_o   (signal``pay_tvalid), \
    .port``pay_tready_i   (signal``pay_tready), \
    .port``pay_tdata_o    (signal``pay_tdata), \
    .port``pay_tid_o      (signal``pay_tid), \
    .port``pay_tlast_o    (signal``pay_tlast), \
    .port``pay_credit_i   (signal``pay_credit)

`define BZT_POOL_PORTS_ROW_RESPONSE_AT(port, signal) \
    .port``rsp_tvalid_i   (signal``rsp_tvalid), \
    .port``rsp_tready_o   (signal``rsp_tready), \
    .port``rsp_tdata_i    (signal``rsp_tdata), \
    .port``rsp_tid_i      (signal``rsp_tid), \
    .port``rsp_tlast_i    (signal``rsp_tlast), \
    .port``rsp_tuser_i    (signal``rsp_tuser), \
    .port``rsp_credit_o   (signal``rsp_credit)

`define BZT_POOL_PORTS_ROW_REQUEST `BZT_POOL_PORTS_ROW_REQUEST_AT(, )
`define BZT_POOL_PORTS_ROW_UPDATE `BZT_POOL_PORTS_ROW_UPDATE_AT(, )
`define BZT_POOL_PORTS_ROW_RESPONSE `BZT_POOL_PORTS_ROW_RESPONSE_AT(, )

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

// Adagrad engine top. Its host ports are the cache's host port and its row
// ports the pooling engine's row port, each under a port prefix, with a ready
// added to the request on both sides.
`define BZT_ADA_PORTS_TOP(host_prefix, row_prefix, apb_prefix) \
    .clk_i            (clk), \
    .rst_ni           (rst_n), \
    `BZT_PORTS_REQUEST_AT(host_, host_prefix), \
    .host_req_ready_o (host_prefix``req_ready), \
    `BZT_PORTS_UPDATE_AT(host_, host_prefix), \
    `BZT_PORTS_RESPONSE_AT(host_, host_prefix), \
    `BZT_POOL_PORTS_ROW_REQUEST_AT(row_, row_prefix), \
    .row_req_ready_i  (row_prefix``req_ready), \
    `BZT_POOL_PORTS_ROW_UPDATE_AT(row_, row_prefix), \
    `BZT_POOL_PORTS_ROW_RESPONSE_AT(row_, row_prefix), \
    `BZT_PORTS_APB_OF(apb_prefix), \
    .irq_o            (apb_prefix``irq)

// Signals of the cache's host port, named with a prefix, which may be empty,
// for a scope that holds NumTenants
`define BZT_SIGNALS_HOST_OF(prefix) \
  logic                  prefix``req_valid; \
  tenant_t               prefix``req_tenant; \
  table_t                prefix``req_table; \
  row_t                  prefix``req_row; \
  tag_t                  prefix``req_tag; \
  logic                  prefix``req_opcode; \
  logic [NumTenants-1:0] prefix``req_credit; \
  logic                  prefix``pay_tvalid; \
  logic                  prefix``pay_tready; \
  data_t                 prefix``pay_tdata; \
  tenant_t               prefix``pay_tid; \
  logic                  prefix``pay_tlast; \
  logic [NumTenants-1:0] prefix``pay_credit; \
  logic                  prefix``rsp_tvalid; \
  logic                  prefix``rsp_tready; \
  data_t                 prefix``rsp_tdata; \
  tenant_t               prefix``rsp_tid; \
  logic                  prefix``rsp_tlast; \
  rsp_user_t             prefix``rsp_tuser; \
  logic [NumTenants-1:0] prefix``rsp_credit;

`define BZT_SIGNALS_AXI \
  logic               arvalid, arready, rvalid, rready, rlast; \
  logic               awvalid, awready, wvalid, wready, wlast, bvalid, bready; \
  logic [AxiIdW-1:0]  arid, rid, awid, bid; \
  logic [AddrW-1:0]   araddr, awaddr; \
  logic [7:0]         arlen, awlen; \
  logic [2:0]         arsize, awsize, arprot, awprot; \
  logic [1:0]         arburst, awburst, rresp, bresp; \
  logic [3:0]         arcache, awcache; \
  data_t              rdata, wdata; \
  logic [DataW/8-1:0] wstrb;

// Register port and interrupt, named with a prefix, which may be empty
`define BZT_SIGNALS_APB_OF(prefix) \
  logic                prefix``psel, prefix``penable, prefix``pwrite; \
  logic                prefix``pready, prefix``pslverr, prefix``irq; \
  logic [ApbAddrW-1:0] prefix``paddr; \
  logic [31:0]         prefix``pwdata, prefix``prdata; \
  logic [3:0]          prefix``pstrb; \
  logic [2:0]          prefix``pprot;

// Index, gradient and output streams of the pooling engine
`define BZT_POOL_SIGNALS_STREAMS \
  logic           idx_tvalid; \
  logic           idx_tready; \
  pool_entry_t    idx_tdata; \
  logic           idx_tlast; \
  logic           grad_tvalid; \
  logic           grad_tready; \
  data_t          grad_tdata; \
  logic           grad_tlast; \
  logic           out_tvalid; \
  logic           out_tready; \
  data_t          out_tdata; \
  logic           out_tlast; \
  pool_out_user_t out_tuser;

`endif
