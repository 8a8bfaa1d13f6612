// Adagrad response credit rules

module bzt_ada_credit_rules
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter  int unsigned NumTenants = MaxTenants,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input tenant_t                                          tenant_i,
    input logic         [NumTenants-1:0]                    host_rsp_credit_i,
    input logic         [NumTenants-1:0]                    row_rsp_credit_o,
    input ada_own_rsp_t                                     own_o,
    input logic                                             send,
    input logic                                             own_take,
    input logic         [NumTenants-1:0][AdaCreditCountW-1:0] rsp_counts_q
);

  `include "bzt_rules.svh"

  localparam int unsigned CountW = AdaCreditCountW + 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  // ---------------------------------------------------------------------------
  // Credits of each tenant as the specification counts them
  // ---------------------------------------------------------------------------

  // A pulse at bit t counts for tenant t in the next cycle, saturating at the
  // maximum, and a forwarded request or an own response spends one of the
  // tenant in TENANT
  tenant_idx_t             tenant_idx;
  logic                    spend;
  logic [NumTenants-1:0]   pulse_q;
  logic [NumTenants-1:0]   spend_bit;
  count_t [NumTenants-1:0] held_q;
  count_t [NumTenants-1:0] next_held;
  count_t [NumTenants-1:0] unpaid_q;
  logic                    own_spent_q;

  assign tenant_idx = tenant_idx_t'(tenant_i);
  assign spend      = send || own_take;

  always_comb begin
    spend_bit = '0;
    spend_bit[tenant_idx] = spend;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      next_held[tenant] = held_q[tenant] + count_t'(pulse_q[tenant]) - count_t'(spend_bit[tenant]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q     <= '0;
      held_q      <= '0;
      unpaid_q    <= '0;
      own_spent_q <= 1'b0;
    end else begin
      pulse_q     <= host_rsp_credit_i;
      own_spent_q <= own_take;
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (next_held[tenant] > count_t'(AdaRspCreditMax)) begin
          held_q[tenant] <= count_t'(AdaRspCreditMax);
        end else begin
          held_q[tenant] <= next_held[tenant];
        end

        // Credits spent on requests and not yet granted downstream
        unpaid_q[tenant] <= unpaid_q[tenant] + count_t'(spend_bit[tenant] && send) -
                            count_t'(row_rsp_credit_o[tenant]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  // A request is forwarded or an own response made only while the tenant in
  // TENANT holds a credit
  `BZT_RULE(AdaRspCreditHeld, !spend || (held_q[tenant_idx] != '0))

  // Every own response leaving issue spent exactly one credit, in the cycle
  // before
  `BZT_RULE(AdaRspOwnSpent, own_o.valid == own_spent_q)

  // At most one grant downstream a cycle
  `BZT_RULE(AdaRspGrantOneHot, (row_rsp_credit_o & (row_rsp_credit_o - 1'b1)) == '0)

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_tenant
    // Each count is the specification's: the grants of its own bit,
    // saturating, less one for each request or own response of its tenant
    `BZT_RULE(AdaRspCountKept, count_t'(rsp_counts_q[tenant]) == held_q[tenant])

    // Every grant downstream pays for a forwarded request of its tenant that
    // spent a credit and has had no grant yet
    `BZT_RULE(AdaRspGrantSpent, !row_rsp_credit_o[tenant] || (unpaid_q[tenant] != '0))
  end

endmodule
