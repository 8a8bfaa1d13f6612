// Adagrad response credit proof harness, k-induction depth 2

module bzt_ada_credit_formal
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned NumTenants = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input ada_flight_t           flight_any,
    input ada_pay_t              pay_any,
    input logic                  own_ready_any,
    input logic                  drained_any,
    input tenant_t               tenant_any,
    input logic                  req_ready_any,
    input logic [NumTenants-1:0] req_credit_any,
    input logic                  pay_ready_any,
    input logic [NumTenants-1:0] pay_credit_any,
    input logic [NumTenants-1:0] rsp_credit_any
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;
  logic [7:0] cycle_q = '0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (32'(tenant_any) < NumTenants);
  end

  // ---------------------------------------------------------------------------
  // Unit, every other input free
  // ---------------------------------------------------------------------------

  logic              flight_pop;
  logic              pay_free;
  ada_fwd_t          fwd;
  ada_own_rsp_t      own;
  ada_issue_status_t status;
  logic [3:0]        counters;
  logic              req_valid;
  tenant_t           req_tenant;
  table_t            req_table;
  row_t              req_row;
  tag_t              req_tag;
  logic              req_opcode;
  logic              pay_valid;
  data_t             pay_data;
  tenant_t           pay_tid;
  logic              pay_last;
  logic [NumTenants-1:0] row_rsp_credit;

  bzt_ada_issue #(
      .NumTenants(NumTenants)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flight_i         (flight_any),
      .flight_pop_o     (flight_pop),
      .pay_i            (pay_any),
      .pay_free_o       (pay_free),
      .fwd_o            (fwd),
      .own_o            (own),
      .own_ready_i      (own_ready_any),
      .drained_i        (drained_any),
      .tenant_i         (tenant_any),
      .issue_status_o   (status),
      .ctr_lookup_o     (counters[0]),
      .ctr_update_o     (counters[1]),
      .ctr_raw_o        (counters[2]),
      .ctr_own_o        (counters[3]),
      .row_req_valid_o  (req_valid),
      .row_req_ready_i  (req_ready_any),
      .row_req_tenant_o (req_tenant),
      .row_req_table_o  (req_table),
      .row_req_row_o    (req_row),
      .row_req_tag_o    (req_tag),
      .row_req_opcode_o (req_opcode),
      .row_req_credit_i (req_credit_any),
      .row_pay_tvalid_o (pay_valid),
      .row_pay_tready_i (pay_ready_any),
      .row_pay_tdata_o  (pay_data),
      .row_pay_tid_o    (pay_tid),
      .row_pay_tlast_o  (pay_last),
      .row_pay_credit_i (pay_credit_any),
      .host_rsp_credit_i(rsp_credit_any),
      .row_rsp_credit_o (row_rsp_credit)
  );

  // ---------------------------------------------------------------------------
  // Saturation run: credits at every bit, no requests
  // ---------------------------------------------------------------------------

`ifdef SATURATE
  always_comb begin
    assume (!flight_any.valid && !pay_any.valid && (rsp_credit_any == '1));
  end
`endif

  // ---------------------------------------------------------------------------
  // Harness invariants
  // ---------------------------------------------------------------------------

  typedef struct packed {
    req_t      req;
    ada_kind_e kind;
  } req_slice_t;

  req_slice_t skid;

  assign skid = u_issue.u_req_slice.skid_data_q;

  always_comb begin
    if (rst_ni) begin
      // Request slice: the skid entry holds a request only behind the output
      assert (u_issue.u_req_slice.in_ready_q == !u_issue.u_req_slice.skid_valid_q);
      if (u_issue.u_req_slice.skid_valid_q) assert (u_issue.u_req_slice.out_valid_q);

      // Requests in the slice carry a tenant that the unit serves
      if (req_valid) assert (32'(req_tenant) < NumTenants);
      if (u_issue.u_req_slice.skid_valid_q) assert (32'(skid.req.tenant) < NumTenants);

      // The checker's pulses and own responses are the unit's
      assert (u_issue.u_credit_rules.pulse_q == u_issue.rsp_grant_q);
      assert (u_issue.u_credit_rules.own_spent_q == u_issue.own_q);

      // Each tenant's flag, and its requests without a grant in the slice and
      // in the grant register
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        assert (u_issue.rsp_nonzero_q[tenant] == (u_issue.rsp_counts_q[tenant] != '0));
        assert (32'(u_issue.u_credit_rules.unpaid_q[tenant]) ==
                32'(req_valid && (32'(req_tenant) == tenant)) +
                32'(u_issue.u_req_slice.skid_valid_q && (32'(skid.req.tenant) == tenant)) +
                32'(row_rsp_credit[tenant]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  logic [NumTenants-1:0] held;
  logic                  other_pulse;
  tenant_t               tenant_prev_q;

  always_ff @(posedge clk_i) begin
    tenant_prev_q <= tenant_any;
  end

  always_comb begin
    other_pulse = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      held[tenant] = (u_issue.rsp_counts_q[tenant] != '0);
      if ((32'(tenant) != 32'(tenant_any)) && u_issue.rsp_grant_q[tenant]) other_pulse = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef SATURATE
      Saturated: cover ((u_issue.rsp_counts_q[0] == 8'(AdaRspCreditMax)) && u_issue.rsp_grant_q[0]);
`else
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      SpendLast: cover (u_issue.send && (u_issue.rsp_credits_q == 8'd1) &&
                        !u_issue.rsp_grant_q[u_issue.tenant_idx]);
      OwnTaken: cover (u_issue.own_take);
      OwnLast: cover (u_issue.own_take && (u_issue.rsp_credits_q == 8'd1) &&
                      !u_issue.rsp_grant_q[u_issue.tenant_idx]);
      GrantDown: cover ((row_rsp_credit != '0) && (u_issue.rsp_credits_q == '0));
      SpendWithOtherPulse: cover (u_issue.send && other_pulse);
      SwitchKeeps: cover ((tenant_any != tenant_prev_q) && (held == '1));
      GrantAfterSwitch: cover ((row_rsp_credit != '0) && !row_rsp_credit[u_issue.tenant_idx]);
      SliceFull: cover (!u_issue.u_req_slice.in_ready_q);
`endif
    end
  end

endmodule

bind bzt_ada_issue bzt_ada_credit_rules #(
    .NumTenants(NumTenants)
) u_credit_rules (
    `include "bzt_ada_credit_ports.svh"
);
