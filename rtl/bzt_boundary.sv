// Registered port boundary

module bzt_boundary
  import bzt_pkg::*;
#(
    parameter bit          Training   = 1'b1,
    parameter int unsigned NumTenants = MaxTenants
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests, port side and ingress side
    input  logic    req_valid_i,
    input  tenant_t req_tenant_i,
    input  table_t  req_table_i,
    input  row_t    req_row_i,
    input  tag_t    req_tag_i,
    input  logic    req_opcode_i,
    output logic    unit_req_valid_o,
    output tenant_t unit_req_tenant_o,
    output table_t  unit_req_table_o,
    output row_t    unit_req_row_o,
    output tag_t    unit_req_tag_o,
    output logic    unit_req_opcode_o,

    // Update payloads. pay_tready_i is the port's pay_tready_o.
    input  logic    pay_tvalid_i,
    input  logic    pay_tready_i,
    input  data_t   pay_tdata_i,
    input  tenant_t pay_tid_i,
    input  logic    pay_tlast_i,
    output logic    unit_pay_tvalid_o,
    output data_t   unit_pay_tdata_o,
    output tenant_t unit_pay_tid_o,
    output logic    unit_pay_tlast_o,

    // Response credits
    input  logic [NumTenants-1:0] rsp_credit_i,
    output logic [NumTenants-1:0] unit_rsp_credit_o,

    // Responses, egress side and port side
    input  logic      unit_rsp_tvalid_i,
    output logic      unit_rsp_tready_o,
    input  data_t     unit_rsp_tdata_i,
    input  tenant_t   unit_rsp_tid_i,
    input  logic      unit_rsp_tlast_i,
    input  rsp_user_t unit_rsp_tuser_i,
    output logic      rsp_tvalid_o,
    input  logic      rsp_tready_i,
    output data_t     rsp_tdata_o,
    output tenant_t   rsp_tid_o,
    output logic      rsp_tlast_o,
    output rsp_user_t rsp_tuser_o,

    // Memory read address, axim side and port side
    input  logic          unit_arvalid_i,
    output logic          unit_arready_o,
    input  axi_id_t       unit_arid_i,
    input  addr_t         unit_araddr_i,
    input  logic    [7:0] unit_arlen_i,
    input  logic    [2:0] unit_arsize_i,
    input  logic    [1:0] unit_arburst_i,
    input  logic    [3:0] unit_arcache_i,
    input  logic    [2:0] unit_arprot_i,
    output logic          m_axi_arvalid_o,
    input  logic          m_axi_arready_i,
    output axi_id_t       m_axi_arid_o,
    output addr_t         m_axi_araddr_o,
    output logic    [7:0] m_axi_arlen_o,
    output logic    [2:0] m_axi_arsize_o,
    output logic    [1:0] m_axi_arburst_o,
    output logic    [3:0] m_axi_arcache_o,
    output logic    [2:0] m_axi_arprot_o,

    // Memory read data, port side and axim side
    input  logic          m_axi_rvalid_i,
    output logic          m_axi_rready_o,
    input  axi_id_t       m_axi_rid_i,
    input  data_t         m_axi_rdata_i,
    input  logic    [1:0] m_axi_rresp_i,
    input  logic          m_axi_rlast_i,
    output logic          unit_rvalid_o,
    output axi_id_t       unit_rid_o,
    output data_t         unit_rdata_o,
    output logic    [1:0] unit_rresp_o,
    output logic          unit_rlast_o,

    // Memory write address
    input  logic          unit_awvalid_i,
    output logic          unit_awready_o,
    input  axi_id_t       unit_awid_i,
    input  addr_t         unit_awaddr_i,
    input  logic    [7:0] unit_awlen_i,
    input  logic    [2:0] unit_awsize_i,
    input  logic    [1:0] unit_awburst_i,
    input  logic    [3:0] unit_awcache_i,
    input  logic    [2:0] unit_awprot_i,
    output logic          m_axi_awvalid_o,
    input  logic          m_axi_awready_i,
    output axi_id_t       m_axi_awid_o,
    output addr_t         m_axi_awaddr_o,
    output logic    [7:0] m_axi_awlen_o,
    output logic    [2:0] m_axi_awsize_o,
    output logic    [1:0] m_axi_awburst_o,
    output logic    [3:0] m_axi_awcache_o,
    output logic    [2:0] m_axi_awprot_o,

    // Memory write data
    input  logic                unit_wvalid_i,
    output logic                unit_wready_o,
    input  data_t               unit_wdata_i,
    input  logic  [DataW/8-1:0] unit_wstrb_i,
    input  logic                unit_wlast_i,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output data_t               m_axi_wdata_o,
    output logic  [DataW/8-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,

    // Memory write response
    input  logic          m_axi_bvalid_i,
    output logic          m_axi_bready_o,
    input  axi_id_t       m_axi_bid_i,
    input  logic    [1:0] m_axi_bresp_i,
    output logic          unit_bvalid_o,
    output axi_id_t       unit_bid_o,
    output logic    [1:0] unit_bresp_o
);

  `include "bzt_assert.svh"

  typedef struct packed {
    tenant_t   tid;
    logic      last;
    rsp_user_t user;
    data_t     data;
  } rsp_slice_t;

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } addr_slice_t;

  typedef struct packed {
    logic                last;
    logic  [DataW/8-1:0] strb;
    data_t               data;
  } w_slice_t;

  // ---------------------------------------------------------------------------
  // Requests and response credits: one register stage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_req_valid_o  <= 1'b0;
      unit_req_tenant_o <= '0;
      unit_req_table_o  <= '0;
      unit_req_row_o    <= '0;
      unit_req_tag_o    <= '0;
      unit_rsp_credit_o <= '0;
    end else begin
      unit_req_valid_o  <= req_valid_i;
      unit_req_tenant_o <= req_tenant_i;
      unit_req_table_o  <= req_table_i;
      unit_req_row_o    <= req_row_i;
      unit_req_tag_o    <= req_tag_i;
      unit_rsp_credit_o <= rsp_credit_i;
    end
  end

  // Register the opcode only where updates exist
  if (Training) begin : g_req_opcode
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_req_opcode_o <= 1'b0;
      end else begin
        unit_req_opcode_o <= req_opcode_i;
      end
    end
  end else begin : g_no_req_opcode
    logic unused_opcode;

    assign unit_req_opcode_o = 1'b0;
    assign unused_opcode     = req_opcode_i;
  end

  // ---------------------------------------------------------------------------
  // Payload beats: one register stage, a beat taken while pay_tready_o is high
  // ---------------------------------------------------------------------------

  if (Training) begin : g_payload
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_pay_tvalid_o <= 1'b0;
        unit_pay_tid_o    <= '0;
        unit_pay_tlast_o  <= 1'b0;
      end else begin
        unit_pay_tvalid_o <= pay_tvalid_i && pay_tready_i;
        unit_pay_tid_o    <= pay_tid_i;
        unit_pay_tlast_o  <= pay_tlast_i;
      end
    end

    always_ff @(posedge clk_i) begin
      unit_pay_tdata_o <= pay_tdata_i;
    end
  end else begin : g_no_payload
    logic unused_payload;

    assign unit_pay_tvalid_o = 1'b0;
    assign unit_pay_tdata_o  = '0;
    assign unit_pay_tid_o    = '0;
    assign unit_pay_tlast_o  = 1'b0;
    assign unused_payload    = ^{pay_tvalid_i, pay_tready_i, pay_tdata_i, pay_tid_i, pay_tlast_i};
  end

  // ---------------------------------------------------------------------------
  // Responses: register slice
  // ---------------------------------------------------------------------------

  // Carry the opcode through the slice only where updates exist
  localparam int unsigned RspSliceW = $bits(rsp_slice_t) - (Training ? 0 : $bits(opcode_e));

  rsp_slice_t rsp_in, rsp_out;
  logic [RspSliceW-1:0] rsp_in_bits, rsp_out_bits;

  assign rsp_in = '{
          tid: unit_rsp_tid_i,
          last: unit_rsp_tlast_i,
          user: unit_rsp_tuser_i,
          data: unit_rsp_tdata_i
      };

  if (Training) begin : g_rsp_opcode
    assign rsp_in_bits = rsp_in;
    assign rsp_out     = rsp_out_bits;
  end else begin : g_rsp_lookup
    typedef struct packed {
      tenant_t tid;
      logic    last;
      tag_t    tag;
      status_e status;
      data_t   data;
    } lookup_slice_t;

    lookup_slice_t lookup_in, lookup_out;
    logic unused_opcode;

    assign lookup_in = '{
            tid: rsp_in.tid,
            last: rsp_in.last,
            tag: rsp_in.user.tag,
            status: rsp_in.user.status,
            data: rsp_in.data
        };
    assign rsp_in_bits = lookup_in;
    assign lookup_out = rsp_out_bits;
    assign rsp_out = '{
            tid: lookup_out.tid,
            last: lookup_out.last,
            user: '{tag: lookup_out.tag, opcode: OP_LOOKUP, status: lookup_out.status},
            data: lookup_out.data
        };
    assign unused_opcode = rsp_in.user.opcode;
  end

  bzt_reg_slice #(
      .Width(RspSliceW)
  ) u_rsp_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (unit_rsp_tvalid_i),
      .in_ready_o (unit_rsp_tready_o),
      .in_data_i  (rsp_in_bits),
      .out_valid_o(rsp_tvalid_o),
      .out_ready_i(rsp_tready_i),
      .out_data_o (rsp_out_bits)
  );

  assign rsp_tdata_o = rsp_out.data;
  assign rsp_tid_o   = rsp_out.tid;
  assign rsp_tlast_o = rsp_out.last;
  assign rsp_tuser_o = rsp_out.user;

  // ---------------------------------------------------------------------------
  // AR: register slice
  // ---------------------------------------------------------------------------

  addr_slice_t ar_in, ar_out;

  assign ar_in = '{
          id: unit_arid_i,
          addr: unit_araddr_i,
          len: unit_arlen_i,
          size: unit_arsize_i,
          burst: unit_arburst_i,
          cache: unit_arcache_i,
          prot: unit_arprot_i
      };

  bzt_reg_slice #(
      .Width($bits(addr_slice_t))
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (unit_arvalid_i),
      .in_ready_o (unit_arready_o),
      .in_data_i  (ar_in),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out)
  );

  assign m_axi_arid_o    = ar_out.id;
  assign m_axi_araddr_o  = ar_out.addr;
  assign m_axi_arlen_o   = ar_out.len;
  assign m_axi_arsize_o  = ar_out.size;
  assign m_axi_arburst_o = ar_out.burst;
  assign m_axi_arcache_o = ar_out.cache;
  assign m_axi_arprot_o  = ar_out.prot;

  // ---------------------------------------------------------------------------
  // R: registered ready and one register stage
  // ---------------------------------------------------------------------------

  // Raise R and B ready from one flop, low in reset
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      unit_rvalid_o <= 1'b0;
      unit_rid_o    <= '0;
      unit_rresp_o  <= '0;
      unit_rlast_o  <= 1'b0;
    end else begin
      ready_q       <= 1'b1;
      unit_rvalid_o <= m_axi_rvalid_i && ready_q;
      unit_rid_o    <= m_axi_rid_i;
      unit_rresp_o  <= m_axi_rresp_i;
      unit_rlast_o  <= m_axi_rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    unit_rdata_o <= m_axi_rdata_i;
  end

  assign m_axi_rready_o = ready_q;

  // ---------------------------------------------------------------------------
  // AW, W and B (training only)
  // ---------------------------------------------------------------------------

  if (Training) begin : g_write
    addr_slice_t aw_in, aw_out;
    w_slice_t w_in, w_out;

    assign aw_in = '{
            id: unit_awid_i,
            addr: unit_awaddr_i,
            len: unit_awlen_i,
            size: unit_awsize_i,
            burst: unit_awburst_i,
            cache: unit_awcache_i,
            prot: unit_awprot_i
        };

    bzt_reg_slice #(
        .Width($bits(addr_slice_t))
    ) u_aw_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (unit_awvalid_i),
        .in_ready_o (unit_awready_o),
        .in_data_i  (aw_in),
        .out_valid_o(m_axi_awvalid_o),
        .out_ready_i(m_axi_awready_i),
        .out_data_o (aw_out)
    );

    assign m_axi_awid_o    = aw_out.id;
    assign m_axi_awaddr_o  = aw_out.addr;
    assign m_axi_awlen_o   = aw_out.len;
    assign m_axi_awsize_o  = aw_out.size;
    assign m_axi_awburst_o = aw_out.burst;
    assign m_axi_awcache_o = aw_out.cache;
    assign m_axi_awprot_o  = aw_out.prot;

    assign w_in = '{last: unit_wlast_i, strb: unit_wstrb_i, data: unit_wdata_i};

    bzt_reg_slice #(
        .Width($bits(w_slice_t))
    ) u_w_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (unit_wvalid_i),
        .in_ready_o (unit_wready_o),
        .in_data_i  (w_in),
        .out_valid_o(m_axi_wvalid_o),
        .out_ready_i(m_axi_wready_i),
        .out_data_o (w_out)
    );

    assign m_axi_wdata_o = w_out.data;
    assign m_axi_wstrb_o = w_out.strb;
    assign m_axi_wlast_o = w_out.last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_bvalid_o <= 1'b0;
        unit_bid_o    <= '0;
        unit_bresp_o  <= '0;
      end else begin
        unit_bvalid_o <= m_axi_bvalid_i && ready_q;
        unit_bid_o    <= m_axi_bid_i;
        unit_bresp_o  <= m_axi_bresp_i;
      end
    end

    assign m_axi_bready_o = ready_q;
  end else begin : g_no_write
    logic unused_write;

    assign unit_awready_o  = 1'b0;
    assign unit_wready_o   = 1'b0;
    assign unit_bvalid_o   = 1'b0;
    assign unit_bid_o      = '0;
    assign unit_bresp_o    = '0;
    assign m_axi_awvalid_o = 1'b0;
    assign m_axi_awid_o    = '0;
    assign m_axi_awaddr_o  = '0;
    assign m_axi_awlen_o   = '0;
    assign m_axi_awsize_o  = '0;
    assign m_axi_awburst_o = '0;
    assign m_axi_awcache_o = '0;
    assign m_axi_awprot_o  = '0;
    assign m_axi_wvalid_o  = 1'b0;
    assign m_axi_wdata_o   = '0;
    assign m_axi_wstrb_o   = '0;
    assign m_axi_wlast_o   = 1'b0;
    assign m_axi_bready_o  = 1'b0;
    assign unused_write    = ^{unit_awvalid_i, unit_awid_i, unit_awaddr_i, unit_awlen_i,
                               unit_awsize_i, unit_awburst_i, unit_awcache_i, unit_awprot_i,
                               m_axi_awready_i, unit_wvalid_i, unit_wdata_i, unit_wstrb_i,
                               unit_wlast_i, m_axi_wready_i, m_axi_bvalid_i, m_axi_bid_i,
                               m_axi_bresp_i};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Readies rise one cycle after reset and stay high; nothing is taken while
  // they are low
  `BZT_ASSERT(RreadyAfterReset, $past(rst_ni) |-> m_axi_rready_o)
  `BZT_ASSERT(BreadyAfterReset, !Training || !$past(rst_ni) || m_axi_bready_o)
  `BZT_ASSERT(RTakenWithReady, unit_rvalid_o |-> $past(m_axi_rready_o))
  `BZT_ASSERT(PayTakenWithReady, unit_pay_tvalid_o |-> $past(pay_tready_i))
  `BZT_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `BZT_ASSERT_KNOWN(RValidKnown, m_axi_rvalid_i)
  `BZT_ASSERT(PayValidKnown, !Training || !$isunknown(pay_tvalid_i))
  `BZT_ASSERT(BValidKnown, !Training || !$isunknown(m_axi_bvalid_i))

endmodule
