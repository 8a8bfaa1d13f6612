// Pooling engine training top level

module bzt_pool_train_top
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter int unsigned NumSlots   = MaxSlots,
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned ReqCredits = DefaultReqCredits,
    parameter int unsigned PayCredits = DefaultPayCredits
) (
    input logic clk_i,
    input logic rst_ni,

    // Index entries
    input  logic              idx_tvalid_i,
    output logic              idx_tready_o,
    input  logic [EntryW-1:0] idx_tdata_i,
    input  logic              idx_tlast_i,

    // Gradient rows
    input  logic             grad_tvalid_i,
    output logic             grad_tready_o,
    input  logic [DataW-1:0] grad_tdata_i,
    input  logic             grad_tlast_i,

    // Pooled output
    output logic                out_tvalid_o,
    input  logic                out_tready_i,
    output logic [   DataW-1:0] out_tdata_o,
    output logic                out_tlast_o,
    output logic [OutUserW-1:0] out_tuser_o,

    // Row requests
    output logic                  req_valid_o,
    input  logic                  req_ready_i,
    output logic [   TenantW-1:0] req_tenant_o,
    output logic [    TableW-1:0] req_table_o,
    output logic [      RowW-1:0] req_row_o,
    output logic [      TagW-1:0] req_tag_o,
    output logic                  req_opcode_o,
    input  logic [NumTenants-1:0] req_credit_i,

    // Row payloads
    output logic                  pay_tvalid_o,
    input  logic                  pay_tready_i,
    output logic [     DataW-1:0] pay_tdata_o,
    output logic [   TenantW-1:0] pay_tid_o,
    output logic                  pay_tlast_o,
    input  logic [NumTenants-1:0] pay_credit_i,

    // Row responses
    input  logic                  rsp_tvalid_i,
    output logic                  rsp_tready_o,
    input  logic [     DataW-1:0] rsp_tdata_i,
    input  logic [   TenantW-1:0] rsp_tid_i,
    input  logic                  rsp_tlast_i,
    input  logic [  RspUserW-1:0] rsp_tuser_i,
    output logic [NumTenants-1:0] rsp_credit_o,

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

  bzt_pool_core #(
      .Training  (1'b1),
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .idx_tvalid_i (idx_tvalid_i),
      .idx_tready_o (idx_tready_o),
      .idx_tdata_i  (pool_entry_t'(idx_tdata_i)),
      .idx_tlast_i  (idx_tlast_i),
      .grad_tvalid_i(grad_tvalid_i),
      .grad_tready_o(grad_tready_o),
      .grad_tdata_i (grad_tdata_i),
      .grad_tlast_i (grad_tlast_i),
      .out_tvalid_o (out_tvalid_o),
      .out_tready_i (out_tready_i),
      .out_tdata_o  (out_tdata_o),
      .out_tlast_o  (out_tlast_o),
      .out_tuser_o  (out_tuser_o),
      .req_valid_o  (req_valid_o),
      .req_ready_i  (req_ready_i),
      .req_tenant_o (req_tenant_o),
      .req_table_o  (req_table_o),
      .req_row_o    (req_row_o),
      .req_tag_o    (req_tag_o),
      .req_opcode_o (req_opcode_o),
      .req_credit_i (req_credit_i),
      .pay_tvalid_o (pay_tvalid_o),
      .pay_tready_i (pay_tready_i),
      .pay_tdata_o  (pay_tdata_o),
      .pay_tid_o    (pay_tid_o),
      .pay_tlast_o  (pay_tlast_o),
      .pay_credit_i (pay_credit_i),
      .rsp_tvalid_i (rsp_tvalid_i),
      .rsp_tready_o (rsp_tready_o),
      .rsp_tdata_i  (rsp_tdata_i),
      .rsp_tid_i    (rsp_tid_i),
      .rsp_tlast_i  (rsp_tlast_i),
      .rsp_tuser_i  (rsp_user_t'(rsp_tuser_i)),
      .rsp_credit_o (rsp_credit_o),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .pready_o     (pready_o),
      .prdata_o     (prdata_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_o)
  );

endmodule
