// Pooling engine core

module bzt_pool_core
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter bit          Training   = 1'b1,
    parameter int unsigned NumSlots   = MaxSlots,
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned ReqCredits = DefaultReqCredits,
    parameter int unsigned PayCredits = DefaultPayCredits
) (
    input logic clk_i,
    input logic rst_ni,

    // Index entries
    input  logic        idx_tvalid_i,
    output logic        idx_tready_o,
    input  pool_entry_t idx_tdata_i,
    input  logic        idx_tlast_i,

    // Gradient rows
    input  logic  grad_tvalid_i,
    output logic  grad_tready_o,
    input  data_t grad_tdata_i,
    input  logic  grad_tlast_i,

    // Pooled output
    output logic           out_tvalid_o,
    input  logic           out_tready_i,
    output data_t          out_tdata_o,
    output logic           out_tlast_o,
    output pool_out_user_t out_tuser_o,

    // Row requests
    output logic                     req_valid_o,
    input  logic                     req_ready_i,
    output tenant_t                  req_tenant_o,
    output table_t                   req_table_o,
    output row_t                     req_row_o,
    output tag_t                     req_tag_o,
    output logic                     req_opcode_o,
    input  logic    [NumTenants-1:0] req_credit_i,

    // Row payloads
    output logic                     pay_tvalid_o,
    input  logic                     pay_tready_i,
    output data_t                    pay_tdata_o,
    output tenant_t                  pay_tid_o,
    output logic                     pay_tlast_o,
    input  logic    [NumTenants-1:0] pay_credit_i,

    // Row responses
    input  logic                       rsp_tvalid_i,
    output logic                       rsp_tready_o,
    input  data_t                      rsp_tdata_i,
    input  tenant_t                    rsp_tid_i,
    input  logic                       rsp_tlast_i,
    input  rsp_user_t                  rsp_tuser_i,
    output logic      [NumTenants-1:0] rsp_credit_o,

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

  // Csr
  logic                              enable;
  logic          [    NumTables-1:0] format;
  tenant_t                           tenant;
  logic                              tenant_hold;

  // Cmd
  logic                              cmd_valid;
  pool_cmd_t                         cmd;
  logic                              cmd_ready;
  logic                              grad_present;
  data_t                             grad_data;
  logic          [GradRowCountW-1:0] grad_rows;
  pool_err_evt_t                     cmd_err;

  // Issue
  pool_status_t                      status;
  pool_alloc_t                       alloc;
  pool_grad_rd_t                     grad_rd;
  logic                              grad_release;
  pool_scale_t                       scale;
  pool_beat_t                        scale_beat;
  logic                              ctr_row;
  logic                              ctr_update;
  logic                              ctr_stall;

  // Rob, mac and out
  logic                              slot_free;
  pool_err_evt_t                     rsp_err;
  pool_err_evt_t                     row_err;
  pool_err_evt_t                     credit_err;
  pool_drain_t                       drain;
  pool_result_t                      result;
  logic                              out_free;
  logic                              ctr_fwd_bag;
  logic                              ctr_bwd_bag;
  logic                              ctr_err_bag;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  bzt_pool_csr #(
      .Training  (Training),
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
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
      .irq_o        (irq_o),
      .enable_o     (enable),
      .format_o     (format),
      .tenant_o     (tenant),
      .tenant_hold_o(tenant_hold),
      .status_i     (status),
      .grad_rows_i  (grad_rows),
      .cmd_err_i    (cmd_err),
      .rsp_err_i    (rsp_err),
      .row_err_i    (row_err),
      .credit_err_i (credit_err),
      .ctr_row_i    (ctr_row),
      .ctr_update_i (ctr_update),
      .ctr_stall_i  (ctr_stall),
      .ctr_fwd_bag_i(ctr_fwd_bag),
      .ctr_bwd_bag_i(ctr_bwd_bag),
      .ctr_err_bag_i(ctr_err_bag)
  );

  // ---------------------------------------------------------------------------
  // Entry intake, framing and gradient buffer
  // ---------------------------------------------------------------------------

  bzt_pool_cmd #(
      .Training(Training)
  ) u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .idx_tvalid_i  (idx_tvalid_i),
      .idx_tready_o  (idx_tready_o),
      .idx_tdata_i   (idx_tdata_i),
      .idx_tlast_i   (idx_tlast_i),
      .grad_tvalid_i (grad_tvalid_i),
      .grad_tready_o (grad_tready_o),
      .grad_tdata_i  (grad_tdata_i),
      .grad_tlast_i  (grad_tlast_i),
      .enable_i      (enable),
      .format_i      (format),
      .cmd_valid_o   (cmd_valid),
      .cmd_o         (cmd),
      .cmd_ready_i   (cmd_ready),
      .grad_present_o(grad_present),
      .grad_rd_i     (grad_rd),
      .grad_data_o   (grad_data),
      .grad_release_i(grad_release),
      .grad_rows_o   (grad_rows),
      .err_o         (cmd_err)
  );

  // ---------------------------------------------------------------------------
  // Slot ring, requests and payloads
  // ---------------------------------------------------------------------------

  bzt_pool_issue #(
      .Training  (Training),
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_ready_o   (cmd_ready),
      .tenant_i      (tenant),
      .tenant_hold_i (tenant_hold),
      .status_o      (status),
      .ctr_row_o     (ctr_row),
      .ctr_update_o  (ctr_update),
      .ctr_stall_o   (ctr_stall),
      .credit_err_o  (credit_err),
      .alloc_o       (alloc),
      .slot_free_i   (slot_free),
      .grad_present_i(grad_present),
      .grad_rd_o     (grad_rd),
      .grad_release_o(grad_release),
      .scale_o       (scale),
      .scale_beat_i  (scale_beat),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .req_tenant_o  (req_tenant_o),
      .req_table_o   (req_table_o),
      .req_row_o     (req_row_o),
      .req_tag_o     (req_tag_o),
      .req_opcode_o  (req_opcode_o),
      .req_credit_i  (req_credit_i),
      .pay_tvalid_o  (pay_tvalid_o),
      .pay_tready_i  (pay_tready_i),
      .pay_tdata_o   (pay_tdata_o),
      .pay_tid_o     (pay_tid_o),
      .pay_tlast_o   (pay_tlast_o),
      .pay_credit_i  (pay_credit_i),
      .rsp_credit_o  (rsp_credit_o)
  );

  if (Training) begin : g_scale
    bzt_pool_scale u_scale (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .scale_i    (scale),
        .grad_data_i(grad_data),
        .beat_o     (scale_beat)
    );
  end else begin : g_no_scale
    logic unused_scale;

    assign scale_beat   = '0;
    assign unused_scale = ^{scale, grad_data};
  end

  // ---------------------------------------------------------------------------
  // Responses, accumulation and output
  // ---------------------------------------------------------------------------

  bzt_pool_rob #(
      .NumSlots(NumSlots)
  ) u_rob (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rsp_tvalid_i(rsp_tvalid_i),
      .rsp_tready_o(rsp_tready_o),
      .rsp_tdata_i (rsp_tdata_i),
      .rsp_tid_i   (rsp_tid_i),
      .rsp_tlast_i (rsp_tlast_i),
      .rsp_tuser_i (rsp_tuser_i),
      .alloc_i     (alloc),
      .slot_free_o (slot_free),
      .tenant_i    (tenant),
      .rsp_err_o   (rsp_err),
      .row_err_o   (row_err),
      .drain_o     (drain),
      .out_free_i  (out_free)
  );

  bzt_pool_mac u_mac (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .drain_i (drain),
      .result_o(result)
  );

  bzt_pool_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .result_i     (result),
      .out_tvalid_o (out_tvalid_o),
      .out_tready_i (out_tready_i),
      .out_tdata_o  (out_tdata_o),
      .out_tlast_o  (out_tlast_o),
      .out_tuser_o  (out_tuser_o),
      .out_free_o   (out_free),
      .ctr_fwd_bag_o(ctr_fwd_bag),
      .ctr_bwd_bag_o(ctr_bwd_bag),
      .ctr_err_bag_o(ctr_err_bag)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // No port takes a transfer in the first cycle after reset
  `BZT_ASSERT(IdxReadyAfterReset, $rose(rst_ni) |-> !idx_tready_o, clk_i, 1'b1)
  `BZT_ASSERT(GradReadyAfterReset, $rose(rst_ni) |-> !grad_tready_o, clk_i, 1'b1)
  `BZT_ASSERT(RspReadyAfterReset, $rose(rst_ni) |-> !rsp_tready_o, clk_i, 1'b1)

  // The inference build has no gradient or payload side
  if (!Training) begin : g_inference_checks
    `BZT_ASSERT(NoGradientInInference, !grad_tready_o && !pay_tvalid_o)
    `BZT_ASSERT(NoUpdateInInference, req_valid_o |-> !req_opcode_o)
  end

  // The tenant changes only while nothing is in flight
  `BZT_ASSERT(TenantSteadyWhileBusy, !status.idle |=> $stable(tenant))

  `BZT_ASSERT_KNOWN(IdxReadyKnown, idx_tready_o)
  `BZT_ASSERT_KNOWN(GradReadyKnown, grad_tready_o)
  `BZT_ASSERT_KNOWN(OutValidKnown, out_tvalid_o)
  `BZT_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `BZT_ASSERT_KNOWN(PayValidKnown, pay_tvalid_o)
  `BZT_ASSERT_KNOWN(RspReadyKnown, rsp_tready_o)
  `BZT_ASSERT_KNOWN(RspCreditKnown, rsp_credit_o)
  `BZT_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
