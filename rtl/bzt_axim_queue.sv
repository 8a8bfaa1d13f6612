// Per-tenant linked-list request queues

module bzt_axim_queue #(
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned NumIds = bzt_pkg::MaxMshrs,
    parameter int unsigned PayloadW = bzt_pkg::RowAddrW,
    localparam int unsigned IdW = (NumIds > 1) ? $clog2(NumIds) : 1,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [TenantIdxW-1:0] push_tenant_i,
    input  logic [       IdW-1:0] push_id_i,
    input  logic [  PayloadW-1:0] push_payload_i,
    input  logic                  pop_i,
    input  logic [TenantIdxW-1:0] pop_tenant_i,
    output logic [NumTenants-1:0] pending_o,
    output logic [       IdW-1:0] head_id_o,
    output logic [  PayloadW-1:0] head_payload_o
);

  `include "bzt_assert.svh"

  localparam int unsigned CountW = $clog2(NumIds + 1);

  logic [NumIds-1:0][PayloadW-1:0] payload_q;
  logic [NumIds-1:0][     IdW-1:0] next_q;
  logic [NumTenants-1:0][IdW-1:0] head_d, head_q;
  logic [NumTenants-1:0][IdW-1:0] tail_d, tail_q;
  logic [NumTenants-1:0][CountW-1:0] count_d, count_q;
  logic link;

  // Update heads, tails and counts
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_q;
    link = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      logic push_here;
      logic pop_here;
      logic empty_after_pop;
      push_here = push_i && (push_tenant_i == TenantIdxW'(tenant));
      pop_here = pop_i && (pop_tenant_i == TenantIdxW'(tenant));
      empty_after_pop = (count_q[tenant] == '0) || (pop_here && (count_q[tenant] == CountW'(1)));
      count_d[tenant] = count_q[tenant] + CountW'(push_here) - CountW'(pop_here);
      if (push_here && empty_after_pop) begin
        head_d[tenant] = push_id_i;
      end else if (pop_here) begin
        head_d[tenant] = next_q[head_q[tenant]];
      end
      if (push_here) begin
        tail_d[tenant] = push_id_i;
        link = !empty_after_pop;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  // Store payloads and links by id. Entries are read only while listed.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      payload_q[push_id_i] <= push_payload_i;
    end
    if (link) begin
      next_q[tail_q[push_tenant_i]] <= push_id_i;
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      pending_o[tenant] = (count_q[tenant] != '0);
    end
  end

  assign head_id_o = head_q[pop_tenant_i];
  assign head_payload_o = payload_q[head_id_o];

  `BZT_ASSERT(PopPending, pop_i |-> pending_o[pop_tenant_i])
  `BZT_ASSERT(TenantInRange, push_i |-> (32'(push_tenant_i) < NumTenants))
  `BZT_ASSERT(IdInRange, push_i |-> (32'(push_id_i) < NumIds))

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_count_check
    `BZT_ASSERT(CountBound, count_q[tenant] <= CountW'(NumIds))
  end

endmodule
