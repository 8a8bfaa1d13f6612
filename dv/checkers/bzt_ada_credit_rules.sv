// Adagrad response credit rules

module bzt_ada_credit_rules
  import bzt_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter  int unsigned NumTenants = MaxTenants,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input tenant_t                              tenant_i,
    input logic                [NumTenants-1:0] host_rsp_credit_i,
    input logic                [NumTenants-1:0] row_rsp_credit_o,
    input logic                                 row_req_valid_o,
    input logic                                 req_room,
    input logic                                 send,
    input logic                                 own_take,
    input logic [AdaCreditCountW-1:0]           rsp_credits_q
);

  `include "bzt_rules.svh"

  localparam int unsigned LedgerW = AdaCreditCountW + 2;

  typedef logic [LedgerW-1:0] ledger_t;

  // ---------------------------------------------------------------------------
  // Credits received from upstream at the tenant's bit and not yet granted
  // downstream, saturating far above anything the unit can hold
  // ---------------------------------------------------------------------------

  tenant_t tenant_q;
  logic    change;
  logic    spend;
  logic    received;
  logic    granted;
  ledger_t owed;
  ledger_t ledger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenant_q <= '0;
    end else begin
      tenant_q <= tenant_i;
    end
  end

  assign change   = (tenant_q != tenant_i);
  assign spend    = send || own_take;
  assign received = host_rsp_credit_i[TenantIdxW'(tenant_i)];
  assign granted  = (row_rsp_credit_o != '0);

  // Credits spent on requests that are still in the request slice or whose
  // grant pulses now
  assign owed = ledger_t'(row_req_valid_o) + ledger_t'(!req_room) + ledger_t'(granted);

  // A tenant change drops the credits held, as the unit drops them, but not
  // those already spent on requests
  ledger_t kept;

  assign kept = change ? ledger_q - ledger_t'(rsp_credits_q) + ledger_t'(send) : ledger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ledger_q <= '0;
    end else if (received && (kept != '1)) begin
      ledger_q <= kept + 1'b1 - ledger_t'(granted);
    end else begin
      ledger_q <= kept - ledger_t'(granted);
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  // The count never goes below zero or above its saturation count
  `BZT_RULE(AdaRspCreditHeld, !spend || (rsp_credits_q != '0))
  `BZT_RULE(AdaRspCreditsInRange, 32'(rsp_credits_q) <= AdaRspCreditMax)

  // Every grant downstream is paid from a credit received from upstream
  `BZT_RULE(AdaRspGrantReceived, !granted || (ledger_q != '0))

  // The credits received and not granted cover those held and those spent on
  // requests not yet granted
  `BZT_RULE(AdaRspCreditsCovered, 32'(ledger_q) >= 32'(rsp_credits_q) + 32'(owed))

  // One grant a cycle
  `BZT_RULE(AdaRspGrantOneHot, (row_rsp_credit_o & (row_rsp_credit_o - 1'b1)) == '0)

endmodule
