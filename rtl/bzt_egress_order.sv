// Per-tenant completion-order lists

module bzt_egress_order #(
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned NumRows = bzt_pkg::MaxRespRows,
    parameter int unsigned NumPushes = 3,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1,
    localparam int unsigned RowIdxW = (NumRows > 1) ? $clog2(NumRows) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Appends in list order, lowest index first
    input logic [NumPushes-1:0]                 push_i,
    input logic [NumPushes-1:0][TenantIdxW-1:0] push_tenant_i,
    input logic [NumPushes-1:0][   RowIdxW-1:0] push_row_i,

    // Removal of one list head
    input logic                  pop_i,
    input logic [TenantIdxW-1:0] pop_tenant_i,

    output logic [NumTenants-1:0]              valid_o,
    output logic [NumTenants-1:0][RowIdxW-1:0] head_o
);

  `include "bzt_assert.svh"

  localparam int unsigned CountW = $clog2(NumRows + 1);

  logic [NumRows-1:0][RowIdxW-1:0] next_d, next_q;
  logic [NumTenants-1:0][RowIdxW-1:0] head_d, head_q;
  logic [NumTenants-1:0][RowIdxW-1:0] tail_d, tail_q;
  logic [NumTenants-1:0][CountW-1:0] count_d, count_q;

  // Unlink the popped head, then link each append behind the tail
  always_comb begin
    next_d  = next_q;
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    if (pop_i) begin
      head_d[pop_tenant_i]  = next_q[head_q[pop_tenant_i]];
      count_d[pop_tenant_i] = count_d[pop_tenant_i] - 1'b1;
    end
    for (int push = 0; push < NumPushes; push++) begin
      if (push_i[push]) begin
        if (count_d[push_tenant_i[push]] == '0) begin
          head_d[push_tenant_i[push]] = push_row_i[push];
        end else begin
          next_d[tail_d[push_tenant_i[push]]] = push_row_i[push];
        end
        tail_d[push_tenant_i[push]]  = push_row_i[push];
        count_d[push_tenant_i[push]] = count_d[push_tenant_i[push]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      next_q  <= next_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_out
    assign valid_o[tenant] = (count_q[tenant] != '0);
  end

  assign head_o = head_q;

  `BZT_ASSERT(PopNonEmpty, pop_i |-> valid_o[pop_tenant_i])

  for (genvar push = 0; push < NumPushes; push++) begin : g_checks
    `BZT_ASSERT(PushTenantInRange, push_i[push] |-> (32'(push_tenant_i[push]) < NumTenants))
    `BZT_ASSERT(PushRowInRange, push_i[push] |-> (32'(push_row_i[push]) < NumRows))
  end

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_counts
    `BZT_ASSERT(CountInRange, count_q[tenant] <= CountW'(NumRows))
  end

endmodule
