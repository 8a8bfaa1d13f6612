// Adagrad engine top level

module bzt_ada_top
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned ReqCredits = AdaDefaultReqCredits,
    parameter int unsigned PayCredits = AdaDefaultPayCredits,
    parameter int unsigned StateRows  = MaxStateRows
) (
    input logic clk_i,
    input logic rst_ni,

    // Host requests
    input  logic                  host_req_valid_i,
    output logic                  host_req_ready_o,
    input  logic [   TenantW-1:0] host_req_tenant_i,
    input  logic [    TableW-1:0] host_req_table_i,
    input  logic [      RowW-1:0] host_req_row_i,
    input  logic [      TagW-1:0] host_req_tag_i,
    input  logic                  host_req_opcode_i,
    output logic [NumTenants-1:0] host_req_credit_o,

    // Host payloads
    input  logic                  host_pay_tvalid_i,
    output logic                  host_pay_tready_o,
    input  logic [     DataW-1:0] host_pay_tdata_i,
    input  logic [   TenantW-1:0] host_pay_tid_i,
    input  logic                  host_pay_tlast_i,
    output logic [NumTenants-1:0] host_pay_credit_o,

    // Host responses
    output logic                  host_rsp_tvalid_o,
    input  logic                  host_rsp_tready_i,
    output logic [     DataW-1:0] host_rsp_tdata_o,
    output logic [   TenantW-1:0] host_rsp_tid_o,
    output logic                  host_rsp_tlast_o,
    output logic [  RspUserW-1:0] host_rsp_tuser_o,
    input  logic [NumTenants-1:0] host_rsp_credit_i,

    // Row requests
    output logic                  row_req_valid_o,
    input  logic                  row_req_ready_i,
    output logic [   TenantW-1:0] row_req_tenant_o,
    output logic [    TableW-1:0] row_req_table_o,
    output logic [      RowW-1:0] row_req_row_o,
    output logic [      TagW-1:0] row_req_tag_o,
    output logic                  row_req_opcode_o,
    input  logic [NumTenants-1:0] row_req_credit_i,

    // Row payloads
    output logic                  row_pay_tvalid_o,
    input  logic                  row_pay_tready_i,
    output logic [     DataW-1:0] row_pay_tdata_o,
    output logic [   TenantW-1:0] row_pay_tid_o,
    output logic                  row_pay_tlast_o,
    input  logic [NumTenants-1:0] row_pay_credit_i,

    // Row responses
    input  logic                  row_rsp_tvalid_i,
    output logic                  row_rsp_tready_o,
    input  logic [     DataW-1:0] row_rsp_tdata_i,
    input  logic [   TenantW-1:0] row_rsp_tid_i,
    input  logic                  row_rsp_tlast_i,
    input  logic [  RspUserW-1:0] row_rsp_tuser_i,
    output logic [NumTenants-1:0] row_rsp_credit_o,

    // Registers
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [        31:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  `include "bzt_assert.svh"

  rsp_user_t host_rsp_tuser;

  bzt_ada_core #(
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits),
      .StateRows (StateRows)
  ) u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .host_req_valid_i (host_req_valid_i),
      .host_req_ready_o (host_req_ready_o),
      .host_req_tenant_i(host_req_tenant_i),
      .host_req_table_i (host_req_table_i),
      .host_req_row_i   (host_req_row_i),
      .host_req_tag_i   (host_req_tag_i),
      .host_req_opcode_i(opcode_e'(host_req_opcode_i)),
      .host_req_credit_o(host_req_credit_o),
      .host_pay_tvalid_i(host_pay_tvalid_i),
      .host_pay_tready_o(host_pay_tready_o),
      .host_pay_tdata_i (host_pay_tdata_i),
      .host_pay_tid_i   (host_pay_tid_i),
      .host_pay_tlast_i (host_pay_tlast_i),
      .host_pay_credit_o(host_pay_credit_o),
      .host_rsp_tvalid_o(host_rsp_tvalid_o),
      .host_rsp_tready_i(host_rsp_tready_i),
      .host_rsp_tdata_o (host_rsp_tdata_o),
      .host_rsp_tid_o   (host_rsp_tid_o),
      .host_rsp_tlast_o (host_rsp_tlast_o),
      .host_rsp_tuser_o (host_rsp_tuser),
      .host_rsp_credit_i(host_rsp_credit_i),
      .row_req_valid_o  (row_req_valid_o),
      .row_req_ready_i  (row_req_ready_i),
      .row_req_tenant_o (row_req_tenant_o),
      .row_req_table_o  (row_req_table_o),
      .row_req_row_o    (row_req_row_o),
      .row_req_tag_o    (row_req_tag_o),
      .row_req_opcode_o (row_req_opcode_o),
      .row_req_credit_i (row_req_credit_i),
      .row_pay_tvalid_o (row_pay_tvalid_o),
      .row_pay_tready_i (row_pay_tready_i),
      .row_pay_tdata_o  (row_pay_tdata_o),
      .row_pay_tid_o    (row_pay_tid_o),
      .row_pay_tlast_o  (row_pay_tlast_o),
      .row_pay_credit_i (row_pay_credit_i),
      .row_rsp_tvalid_i (row_rsp_tvalid_i),
      .row_rsp_tready_o (row_rsp_tready_o),
      .row_rsp_tdata_i  (row_rsp_tdata_i),
      .row_rsp_tid_i    (row_rsp_tid_i),
      .row_rsp_tlast_i  (row_rsp_tlast_i),
      .row_rsp_tuser_i  (rsp_user_t'(row_rsp_tuser_i)),
      .row_rsp_credit_o (row_rsp_credit_o),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .irq_o            (irq_o)
  );

  assign host_rsp_tuser_o = host_rsp_tuser;

  `BZT_ASSERT_INIT(TenantsFit, (NumTenants >= 1) && (NumTenants <= MaxTenants))
  `BZT_ASSERT_INIT(StateRowsFit, (StateRows >= 2) && (StateRows <= MaxStateRows))
  `BZT_ASSERT(RspUserKnown, host_rsp_tvalid_o |-> !$isunknown({host_rsp_tuser_o, host_rsp_tid_o, host_rsp_tlast_o}))
  `BZT_ASSERT(RowReqKnown, row_req_valid_o |-> !$isunknown({row_req_tenant_o, row_req_table_o, row_req_row_o,
                                                           row_req_tag_o, row_req_opcode_o}))

endmodule
