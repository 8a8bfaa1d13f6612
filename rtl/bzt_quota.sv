// Per-tenant entry quota

module bzt_quota #(
  parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
  parameter int unsigned PoolSize = 64,
  parameter int unsigned ReleaseW = 1,
  localparam int unsigned CountW = $clog2(PoolSize + 1),
  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  bzt_pkg::quota_cfg_t [NumTenants-1:0]    cfg_i,
  input  logic                                    take_i,
  input  logic [TenantIdxW-1:0]                   take_tenant_i,
  input  logic [NumTenants-1:0][ReleaseW-1:0]     release_i,
  output logic [NumTenants-1:0]                   can_take_o,
  output logic [NumTenants-1:0][CountW-1:0]       count_o,
  output logic [CountW-1:0]                       free_o
);

`include "bzt_assert.svh"

  // Compare at the register field width, so a minimum or cap above the pool
  // size does not wrap
  localparam int unsigned FieldW = (CountW > bzt_pkg::QuotaW) ? CountW : bzt_pkg::QuotaW;
  localparam int unsigned SumW = FieldW + TenantIdxW + 1;

  logic [NumTenants-1:0][CountW-1:0] count_d, count_q;
  logic [NumTenants-1:0][FieldW-1:0] owed;
  logic [SumW-1:0]                   used_sum;
  logic [SumW-1:0]                   owed_sum;
  logic                              pool_spare;

  // Count entries per tenant
  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      count_d[tenant] = count_q[tenant] - CountW'(release_i[tenant]);
      if (take_i && (take_tenant_i == TenantIdxW'(tenant))) begin
        count_d[tenant] = count_d[tenant] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Sum what is held and what is still owed to minimums
  always_comb begin
    used_sum = '0;
    owed_sum = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      owed[tenant] = (FieldW'(cfg_i[tenant].min) > FieldW'(count_q[tenant])) ?
                     FieldW'(cfg_i[tenant].min) - FieldW'(count_q[tenant]) : '0;
      used_sum += SumW'(count_q[tenant]);
      owed_sum += SumW'(owed[tenant]);
    end
  end

  // A tenant below its minimum takes its own share. Otherwise it takes a
  // spare entry below its cap.
  assign pool_spare = (used_sum + owed_sum) < SumW'(PoolSize);

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      can_take_o[tenant] = (used_sum < SumW'(PoolSize)) &&
                           ((owed[tenant] != '0) ||
                            (pool_spare &&
                             (FieldW'(count_q[tenant]) < FieldW'(cfg_i[tenant].cap))));
    end
  end

  assign count_o = count_q;
  assign free_o  = CountW'(SumW'(PoolSize) - used_sum);

  `BZT_ASSERT(TakeAllowed, take_i |-> can_take_o[take_tenant_i])
  `BZT_ASSERT(PoolNotExceeded, used_sum <= SumW'(PoolSize))

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_checks
    `BZT_ASSERT(ReleaseHeld, count_q[tenant] >= CountW'(release_i[tenant]))
  end

endmodule
