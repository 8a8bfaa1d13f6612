// Adagrad engine core

module bzt_ada_core
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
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
    input  logic                     host_req_valid_i,
    output logic                     host_req_ready_o,
    input  tenant_t                  host_req_tenant_i,
    input  table_t                   host_req_table_i,
    input  row_t                     host_req_row_i,
    input  tag_t                     host_req_tag_i,
    input  opcode_e                  host_req_opcode_i,
    output logic    [NumTenants-1:0] host_req_credit_o,

    // Host payloads
    input  logic                     host_pay_tvalid_i,
    output logic                     host_pay_tready_o,
    input  data_t                    host_pay_tdata_i,
    input  tenant_t                  host_pay_tid_i,
    input  logic                     host_pay_tlast_i,
    output logic    [NumTenants-1:0] host_pay_credit_o,

    // Host responses
    output logic                       host_rsp_tvalid_o,
    input  logic                       host_rsp_tready_i,
    output data_t                      host_rsp_tdata_o,
    output tenant_t                    host_rsp_tid_o,
    output logic                       host_rsp_tlast_o,
    output rsp_user_t                  host_rsp_tuser_o,
    input  logic      [NumTenants-1:0] host_rsp_credit_i,

    // Row requests
    output logic                     row_req_valid_o,
    input  logic                     row_req_ready_i,
    output tenant_t                  row_req_tenant_o,
    output table_t                   row_req_table_o,
    output row_t                     row_req_row_o,
    output tag_t                     row_req_tag_o,
    output logic                     row_req_opcode_o,
    input  logic    [NumTenants-1:0] row_req_credit_i,

    // Row payloads
    output logic                     row_pay_tvalid_o,
    input  logic                     row_pay_tready_i,
    output data_t                    row_pay_tdata_o,
    output tenant_t                  row_pay_tid_o,
    output logic                     row_pay_tlast_o,
    input  logic    [NumTenants-1:0] row_pay_credit_i,

    // Row responses
    input  logic                       row_rsp_tvalid_i,
    output logic                       row_rsp_tready_o,
    input  data_t                      row_rsp_tdata_i,
    input  tenant_t                    row_rsp_tid_i,
    input  logic                       row_rsp_tlast_i,
    input  rsp_user_t                  row_rsp_tuser_i,
    output logic      [NumTenants-1:0] row_rsp_credit_o,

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
  tenant_t                           tenant;
  ada_table_cfg_t    [NumTables-1:0] table_cfg;
  fp32_t                             lr;
  fp32_t                             eps;
  logic                              fence;
  ada_state_cmd_t                    state_cmd;

  // Intake
  ada_flight_t                       flight;
  ada_admit_t                        admit;
  ada_norm_beat_t                    norm_beat;
  data_t                             norm_data;
  frame_phase_t                      phase;
  data_t                             grad_data;
  ada_err_evt_t                      req_err;
  ada_err_evt_t                      pay_err;
  ada_err_evt_t                      admit_err;
  logic                              ctr_stall;
  logic                              intake_idle;

  // Norm, state and rate
  ada_g_t                            g;
  ada_rate_in_t                      rate_in;
  ada_rate_out_t                     rate_out;
  ada_side_t                         rate_side;
  ada_state_done_t                   state_done;
  ada_err_evt_t                      state_err;
  logic                              ctr_corrected;

  // Scale
  ada_grad_rd_t                      grad_rd;
  logic                              release_row;
  ada_pay_t                          pay;

  // Issue and rsp
  logic                              flight_pop;
  logic                              pay_free;
  ada_fwd_t                          fwd;
  ada_own_rsp_t                      own;
  logic                              own_ready;
  logic                              drained;
  ada_issue_status_t                 issue_status;
  logic                              ctr_lookup;
  logic                              ctr_update;
  logic                              ctr_raw;
  logic                              ctr_own;
  ada_err_evt_t                      rsp_err;
  ada_err_evt_t                      issue_err;
  logic                              ctr_row_error;
  logic                              rsp_idle;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  bzt_ada_csr #(
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits),
      .StateRows (StateRows)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .enable_o       (enable),
      .tenant_o       (tenant),
      .table_cfg_o    (table_cfg),
      .lr_o           (lr),
      .eps_o          (eps),
      .fence_o        (fence),
      .cmd_o          (state_cmd),
      .done_i         (state_done),
      .intake_idle_i  (intake_idle),
      .rsp_idle_i     (rsp_idle),
      .issue_status_i (issue_status),
      .req_err_i      (req_err),
      .pay_err_i      (pay_err),
      .admit_err_i    (admit_err),
      .state_err_i    (state_err),
      .rsp_err_i      (rsp_err),
      .issue_err_i    (issue_err),
      .ctr_lookup_i   (ctr_lookup),
      .ctr_update_i   (ctr_update),
      .ctr_raw_i      (ctr_raw),
      .ctr_own_i      (ctr_own),
      .ctr_row_error_i(ctr_row_error),
      .ctr_stall_i    (ctr_stall),
      .ctr_corrected_i(ctr_corrected)
  );

  // ---------------------------------------------------------------------------
  // Intake, gradient buffer and admission
  // ---------------------------------------------------------------------------

  bzt_ada_intake #(
      .NumTenants(NumTenants)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .host_req_valid_i (host_req_valid_i),
      .host_req_ready_o (host_req_ready_o),
      .host_req_tenant_i(host_req_tenant_i),
      .host_req_table_i (host_req_table_i),
      .host_req_row_i   (host_req_row_i),
      .host_req_tag_i   (host_req_tag_i),
      .host_req_opcode_i(host_req_opcode_i),
      .host_req_credit_o(host_req_credit_o),
      .host_pay_tvalid_i(host_pay_tvalid_i),
      .host_pay_tready_o(host_pay_tready_o),
      .host_pay_tdata_i (host_pay_tdata_i),
      .host_pay_tid_i   (host_pay_tid_i),
      .host_pay_tlast_i (host_pay_tlast_i),
      .host_pay_credit_o(host_pay_credit_o),
      .enable_i         (enable),
      .tenant_i         (tenant),
      .table_cfg_i      (table_cfg),
      .lr_i             (lr),
      .eps_i            (eps),
      .fence_i          (fence),
      .flight_o         (flight),
      .flight_pop_i     (flight_pop),
      .admit_o          (admit),
      .norm_beat_o      (norm_beat),
      .norm_data_o      (norm_data),
      .phase_o          (phase),
      .grad_rd_i        (grad_rd),
      .grad_data_o      (grad_data),
      .release_i        (release_row),
      .req_err_o        (req_err),
      .pay_err_o        (pay_err),
      .admit_err_o      (admit_err),
      .ctr_stall_o      (ctr_stall),
      .intake_idle_o    (intake_idle)
  );

  // ---------------------------------------------------------------------------
  // Sum of squares, state step and rate
  // ---------------------------------------------------------------------------

  bzt_ada_norm u_norm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .norm_beat_i(norm_beat),
      .norm_data_i(norm_data),
      .g_o        (g)
  );

  bzt_ada_state #(
      .StateRows(StateRows)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_i        (admit),
      .g_i            (g),
      .rate_o         (rate_in),
      .cmd_i          (state_cmd),
      .done_o         (state_done),
      .err_o          (state_err),
      .ctr_corrected_o(ctr_corrected)
  );

  bzt_ada_rate #(
      .SideW(AdaSideW)
  ) u_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rate_in.valid),
      .m_i    (rate_in.m),
      .lr_i   (rate_in.lr),
      .eps_i  (rate_in.eps),
      .side_i (rate_in.side),
      .valid_o(rate_out.valid),
      .k_o    (rate_out.k),
      .side_o (rate_side)
  );

  assign rate_out.side = rate_side;

  // ---------------------------------------------------------------------------
  // Scaled payloads
  // ---------------------------------------------------------------------------

  bzt_ada_scale u_scale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rate_i     (rate_out),
      .phase_i    (phase),
      .grad_rd_o  (grad_rd),
      .grad_data_i(grad_data),
      .release_o  (release_row),
      .pay_o      (pay),
      .pay_free_i (pay_free)
  );

  // ---------------------------------------------------------------------------
  // Downstream requests, payloads and responses
  // ---------------------------------------------------------------------------

  bzt_ada_issue #(
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flight_i         (flight),
      .flight_pop_o     (flight_pop),
      .pay_i            (pay),
      .pay_free_o       (pay_free),
      .fwd_o            (fwd),
      .own_o            (own),
      .own_ready_i      (own_ready),
      .drained_i        (drained),
      .tenant_i         (tenant),
      .issue_status_o   (issue_status),
      .ctr_lookup_o     (ctr_lookup),
      .ctr_update_o     (ctr_update),
      .ctr_raw_o        (ctr_raw),
      .ctr_own_o        (ctr_own),
      .err_o            (issue_err),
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
      .host_rsp_credit_i(host_rsp_credit_i),
      .row_rsp_credit_o (row_rsp_credit_o)
  );

  bzt_ada_rsp u_rsp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fwd_i            (fwd),
      .own_i            (own),
      .own_ready_o      (own_ready),
      .drained_o        (drained),
      .tenant_i         (tenant),
      .err_o            (rsp_err),
      .ctr_row_error_o  (ctr_row_error),
      .rsp_idle_o       (rsp_idle),
      .row_rsp_tvalid_i (row_rsp_tvalid_i),
      .row_rsp_tready_o (row_rsp_tready_o),
      .row_rsp_tdata_i  (row_rsp_tdata_i),
      .row_rsp_tid_i    (row_rsp_tid_i),
      .row_rsp_tlast_i  (row_rsp_tlast_i),
      .row_rsp_tuser_i  (row_rsp_tuser_i),
      .host_rsp_tvalid_o(host_rsp_tvalid_o),
      .host_rsp_tready_i(host_rsp_tready_i),
      .host_rsp_tdata_o (host_rsp_tdata_o),
      .host_rsp_tid_o   (host_rsp_tid_o),
      .host_rsp_tlast_o (host_rsp_tlast_o),
      .host_rsp_tuser_o (host_rsp_tuser_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // No port takes a transfer in reset. The host request port takes one from
  // the first cycle after reset, the other ports from the second. Before the
  // first reset edge of a simulation the outputs may be unknown, so the
  // checks in reset refuse a one only.
  `BZT_ASSERT(ReqReadyInReset, !rst_ni |-> host_req_ready_o !== 1'b1, clk_i, 1'b1)
  `BZT_ASSERT(PayReadyInReset, !rst_ni |-> host_pay_tready_o !== 1'b1, clk_i, 1'b1)
  `BZT_ASSERT(RspReadyInReset, !rst_ni |-> row_rsp_tready_o !== 1'b1, clk_i, 1'b1)
  `BZT_ASSERT(ApbReadyInReset, !rst_ni |-> pready_o !== 1'b1, clk_i, 1'b1)
  `BZT_ASSERT(ReqReadyAfterReset, $rose(rst_ni) |-> host_req_ready_o, clk_i, 1'b1)
  `BZT_ASSERT(PayReadyAfterReset, $rose(rst_ni) |-> !host_pay_tready_o, clk_i, 1'b1)
  `BZT_ASSERT(RspReadyAfterReset, $rose(rst_ni) |-> !row_rsp_tready_o, clk_i, 1'b1)

  // Valid, credit and interrupt outputs stay low in reset
  `BZT_ASSERT(
      QuietInReset,
      !rst_ni |-> (|{host_rsp_tvalid_o, row_req_valid_o, row_pay_tvalid_o, irq_o, host_req_credit_o, host_pay_credit_o, row_rsp_credit_o}) !== 1'b1,
      clk_i, 1'b1)

  // The tenant changes only while the engine is idle, and no update is
  // stepped under a fence
  `BZT_ASSERT(TenantSteadyWhileBusy, !issue_status.idle |=> $stable(tenant))
  `BZT_ASSERT(FenceStopsSteps, admit.valid && (admit.kind == ADA_KIND_STEP) |-> !$past(fence))

  `BZT_ASSERT_KNOWN(ReqReadyKnown, host_req_ready_o)
  `BZT_ASSERT_KNOWN(PayReadyKnown, host_pay_tready_o)
  `BZT_ASSERT_KNOWN(HostRspValidKnown, host_rsp_tvalid_o)
  `BZT_ASSERT_KNOWN(RowReqValidKnown, row_req_valid_o)
  `BZT_ASSERT_KNOWN(RowPayValidKnown, row_pay_tvalid_o)
  `BZT_ASSERT_KNOWN(RowRspReadyKnown, row_rsp_tready_o)
  `BZT_ASSERT_KNOWN(CreditsKnown, {host_req_credit_o, host_pay_credit_o, row_rsp_credit_o})
  `BZT_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
