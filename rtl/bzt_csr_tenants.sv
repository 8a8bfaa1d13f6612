// Tenant configuration registers

module bzt_csr_tenants
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumRespRows = MaxRespRows
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access from the csr front end
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic                write_i,
    input  logic [ApbDataW-1:0] wdata_i,
    output logic [ApbDataW-1:0] rdata_o,

    output tenant_cfg_t [NumTenants-1:0] tenant_cfg_o
);

  `include "bzt_assert.svh"

  localparam int unsigned TenantRegW = $clog2(TenantStride);
  localparam int unsigned RegionWords = SketchWords / NumTenants;

  // Register layouts
  typedef struct packed {
    logic [15:0] reserved;
    way_mask_t   way_mask;
  } way_mask_reg_t;

  typedef struct packed {
    logic [27:0] reserved;
    weight_t     weight;
  } weight_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    quota_t      cap;
    quota_t      min;
  } quota_reg_t;

  typedef struct packed {
    logic [11:0]            reserved1;
    logic [SketchLog2W-1:0] log2_words;
    logic [5:0]             reserved0;
    sketch_word_idx_t       base;
  } sketch_reg_t;

  typedef struct packed {
    logic [7:0]              reserved;
    logic [AgingWindowW-1:0] window;
  } aging_reg_t;

  function automatic tenant_cfg_t tenant_reset(int unsigned tenant);
    tenant_cfg_t cfg;
    cfg.way_mask = '1;
    cfg.weight = weight_t'(1);
    cfg.mshr_quota.min = quota_t'(NumMshrs / (2 * NumTenants));
    cfg.mshr_quota.cap = quota_t'(NumMshrs);
    cfg.rsp_quota.min = quota_t'(NumRespRows / (2 * NumTenants));
    cfg.rsp_quota.cap = quota_t'(NumRespRows);
    cfg.wb_quota.min = quota_t'(1);
    cfg.wb_quota.cap = quota_t'(NumWbEntries);
    cfg.sketch_base = sketch_word_idx_t'(tenant * RegionWords);
    cfg.sketch_log2_words = SketchLog2W'($clog2(RegionWords));
    cfg.aging_window = '0;
    return cfg;
  endfunction

  function automatic quota_reg_t quota_view(quota_cfg_t quota);
    return quota_reg_t'{reserved: '0, cap: quota.cap, min: quota.min};
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic way_mask;
    logic weight;
    logic mshr_quota;
    logic rsp_quota;
    logic wb_quota;
    logic sketch;
    logic aging;
  } tenant_field_t;

  logic                           in_tenant;
  logic                           tenant_hit;
  logic          [  ApbAddrW-1:0] tenant_rel;
  logic          [  ApbAddrW-1:0] tenant_reg;
  tenant_t                        tenant_sel;
  tenant_field_t                  tenant_field;
  logic          [NumTenants-1:0] tenant_onehot;

  assign tenant_rel = addr_i - RegTenantBase;
  assign in_tenant = (addr_i >= RegTenantBase) &&
      (tenant_rel < ApbAddrW'(MaxTenants * TenantStride));
  assign tenant_sel = tenant_rel[TenantRegW+:TenantW];
  assign tenant_reg = ApbAddrW'(tenant_rel[TenantRegW-1:0]);
  assign tenant_hit = in_tenant && (32'(tenant_sel) < NumTenants);

  always_comb begin
    tenant_field.way_mask   = tenant_reg == RegTenantWayMask;
    tenant_field.weight     = tenant_reg == RegTenantWeight;
    tenant_field.mshr_quota = tenant_reg == RegTenantMshrQuota;
    tenant_field.rsp_quota  = tenant_reg == RegTenantRspQuota;
    tenant_field.wb_quota   = tenant_reg == RegTenantWbQuota;
    tenant_field.sketch     = tenant_reg == RegTenantSketch;
    tenant_field.aging      = tenant_reg == RegTenantAging;

    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      tenant_onehot[tenant] = tenant_hit && (tenant_sel == tenant_t'(tenant));
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  tenant_cfg_t [NumTenants-1:0] tenant_q;
  tenant_cfg_t [NumTenants-1:0] tenant_d;
  tenant_cfg_t                  tenant_view;

  // Give zero outside these registers, so csr can merge the value with its own
  always_comb begin
    tenant_view = '0;
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      if (tenant_onehot[tenant]) tenant_view = tenant_q[tenant];
    end
    rdata_o = '0;
    if (tenant_hit) begin
      if (tenant_field.way_mask) begin
        rdata_o = way_mask_reg_t'{reserved: '0, way_mask: tenant_view.way_mask};
      end
      if (tenant_field.weight) begin
        rdata_o = weight_reg_t'{reserved: '0, weight: tenant_view.weight};
      end
      if (tenant_field.mshr_quota) rdata_o = quota_view(tenant_view.mshr_quota);
      if (tenant_field.rsp_quota) rdata_o = quota_view(tenant_view.rsp_quota);
      if (tenant_field.wb_quota) rdata_o = quota_view(tenant_view.wb_quota);
      if (tenant_field.sketch) begin
        rdata_o = sketch_reg_t'{
            reserved1: '0,
            log2_words: tenant_view.sketch_log2_words,
            reserved0: '0,
            base: tenant_view.sketch_base
        };
      end
      if (tenant_field.aging) begin
        rdata_o = aging_reg_t'{reserved: '0, window: tenant_view.aging_window};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  way_mask_reg_t write_way_mask;
  weight_reg_t   write_weight;
  quota_reg_t    write_quota;
  quota_cfg_t    write_quota_cfg;
  sketch_reg_t   write_sketch;
  aging_reg_t    write_aging;

  // View the write data in each layout
  assign write_way_mask = wdata_i;
  assign write_weight = wdata_i;
  assign write_quota = wdata_i;
  assign write_quota_cfg = '{min: write_quota.min, cap: write_quota.cap};
  assign write_sketch = wdata_i;
  assign write_aging = wdata_i;

  // Reserved bits of written values are dropped
  logic unused_reserved;
  assign unused_reserved = ^{write_way_mask.reserved, write_weight.reserved, write_quota.reserved,
      write_sketch.reserved1, write_sketch.reserved0, write_aging.reserved};

  always_comb begin
    tenant_d = tenant_q;
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      if (write_i && tenant_onehot[tenant]) begin
        if (tenant_field.way_mask) tenant_d[tenant].way_mask = write_way_mask.way_mask;
        if (tenant_field.weight) begin
          // Store weight 0 as 1, so issue and DRR never see a zero quantum
          tenant_d[tenant].weight = write_weight.weight;
          if (tenant_d[tenant].weight == '0) tenant_d[tenant].weight = weight_t'(1);
        end
        if (tenant_field.mshr_quota) tenant_d[tenant].mshr_quota = write_quota_cfg;
        if (tenant_field.rsp_quota) tenant_d[tenant].rsp_quota = write_quota_cfg;
        if (tenant_field.wb_quota) tenant_d[tenant].wb_quota = write_quota_cfg;
        if (tenant_field.sketch) begin
          tenant_d[tenant].sketch_base = write_sketch.base;
          tenant_d[tenant].sketch_log2_words = write_sketch.log2_words;
        end
        if (tenant_field.aging) tenant_d[tenant].aging_window = write_aging.window;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
        tenant_q[tenant] <= tenant_reset(tenant);
      end
    end else begin
      tenant_q <= tenant_d;
    end
  end

  assign tenant_cfg_o = tenant_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsInRange, (NumTenants > 0) && (NumTenants <= MaxTenants))

  `BZT_ASSERT_ONEHOT0(OneTenantSelected, tenant_onehot)
  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_weight_check
    `BZT_ASSERT(WeightNotZero, tenant_q[tenant].weight != '0)
  end

endmodule
