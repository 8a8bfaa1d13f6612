// Per-tenant monitor of the request, response and memory ports

module bzt_tenant_monitor
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
#(
  parameter int NumTenants = 8
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  req_valid_i,
  input tenant_t               req_tenant_i,
  input table_t                req_table_i,
  input row_t                  req_row_i,
  input tag_t                  req_tag_i,
  input logic                  req_opcode_i,
  input logic [NumTenants-1:0] req_credit_i,
  input logic                  rsp_tvalid_i,
  input logic                  rsp_tready_i,
  input tenant_t               rsp_tid_i,
  input logic                  rsp_tlast_i,
  input rsp_user_t             rsp_tuser_i,
  input logic                  arvalid_i,
  input logic                  arready_i,
  input logic [AxiIdW-1:0]     arid_i,
  input logic [AddrW-1:0]      araddr_i,
  input logic                  rvalid_i,
  input logic                  rready_i,
  input logic [AxiIdW-1:0]     rid_i,
  input logic                  rlast_i,
  input logic                  awvalid_i,
  input logic                  awready_i,
  input logic [AddrW-1:0]      awaddr_i
);

  // One answered request
  typedef struct {
    int              tenant;
    tag_t            tag;
    logic [AddrW-1:0] addr;
    opcode_e         opcode;
    longint unsigned accept_cycle;
    longint unsigned first_cycle;
    bit              miss;
    longint unsigned memory_cycles;
    longint unsigned block_cycles;
  } sample_t;

  // Settings
  bit counting;
  bit keep_samples = 1'b1;

  // Per-tenant figures
  int              ar_outstanding[MaxTenants];
  int              ar_outstanding_max[MaxTenants];
  longint unsigned ar_count[MaxTenants];
  longint unsigned aw_count[MaxTenants];
  longint unsigned read_bytes[MaxTenants];
  longint unsigned issued[MaxTenants];
  longint unsigned answered[MaxTenants];
  longint unsigned rows_held_max[MaxTenants];
  longint unsigned rready_low_cycles;
  sample_t         samples[MaxTenants][$];

  // Request and read state
  longint unsigned  accept_cycle_of[MaxTenants][128];
  logic [AddrW-1:0] addr_of[MaxTenants][128];
  opcode_e          opcode_of[MaxTenants][128];
  logic [AddrW-1:0] addr_of_id[64];
  longint unsigned  ar_cycle_of_row[longint unsigned];
  longint unsigned  r_cycle_of_row[longint unsigned];
  bit               in_response;
  longint unsigned  first_cycle;

  // Tenant that owns the table an address falls in, or -1. Large tables may overlap in address,
  // so the table with the nearest base below the address is taken.
  function automatic int tenant_of_addr(input logic [AddrW-1:0] addr);
    int owner;
    logic [AddrW-1:0] nearest;
    owner = -1;
    nearest = '0;
    for (int table_id = 0; table_id < NumTables; table_id++) begin
      if (ref_model.desc[table_id].enable && addr >= ref_model.desc[table_id].base &&
          addr < ref_model.desc[table_id].base + (ref_model.desc[table_id].rows << 8) &&
          (owner < 0 || ref_model.desc[table_id].base >= nearest)) begin
        owner = int'(ref_model.desc[table_id].owner);
        nearest = ref_model.desc[table_id].base;
      end
    end
    return owner;
  endfunction

  function automatic void clear_samples();
    for (int tenant = 0; tenant < MaxTenants; tenant++) begin
      samples[tenant].delete();
      ar_outstanding_max[tenant] = ar_outstanding[tenant];
      rows_held_max[tenant] = issued[tenant] - answered[tenant];
    end
  endfunction

  function automatic void clear_bytes();
    for (int tenant = 0; tenant < MaxTenants; tenant++) read_bytes[tenant] = 0;
  endfunction

  // Largest block latency of a tenant's misses, and the mean, over the kept samples
  function automatic void miss_figures(input int tenant, output longint unsigned largest, output real mean,
                                       output int count);
    longint unsigned total;
    largest = 0;
    total = 0;
    count = 0;
    foreach (samples[tenant][index]) begin
      if (samples[tenant][index].miss) begin
        count++;
        total += samples[tenant][index].block_cycles;
        if (samples[tenant][index].block_cycles > largest) largest = samples[tenant][index].block_cycles;
      end
    end
    mean = count == 0 ? 0.0 : real'(total) / real'(count);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_response = 1'b0;
      for (int tenant = 0; tenant < MaxTenants; tenant++) begin
        ar_outstanding[tenant] = 0;
        issued[tenant] = 0;
        answered[tenant] = 0;
      end
    end else begin
      if (!rready_i) rready_low_cycles++;

      // Requests presented
      if (req_valid_i && int'(req_tenant_i) < NumTenants) begin
        accept_cycle_of[req_tenant_i][req_tag_i] = cycle;
        addr_of[req_tenant_i][req_tag_i] = ref_model.row_addr(int'(req_table_i), req_row_i);
        opcode_of[req_tenant_i][req_tag_i] = opcode_e'(req_opcode_i);
      end
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (req_credit_i[tenant]) issued[tenant]++;
        if (issued[tenant] - answered[tenant] > rows_held_max[tenant]) begin
          rows_held_max[tenant] = issued[tenant] - answered[tenant];
        end
      end

      // Reads by tenant
      if (arvalid_i && arready_i) begin
        int tenant;
        tenant = tenant_of_addr(araddr_i);
        addr_of_id[arid_i] = araddr_i;
        ar_cycle_of_row[araddr_i >> 8] = cycle;
        if (tenant >= 0) begin
          ar_outstanding[tenant]++;
          ar_count[tenant]++;
          if (ar_outstanding[tenant] > ar_outstanding_max[tenant]) ar_outstanding_max[tenant] = ar_outstanding[tenant];
        end
      end
      if (rvalid_i && rready_i) begin
        int tenant;
        tenant = tenant_of_addr(addr_of_id[rid_i]);
        if (tenant >= 0 && counting) read_bytes[tenant] += DataW / 8;
        if (rlast_i) begin
          r_cycle_of_row[addr_of_id[rid_i] >> 8] = cycle;
          if (tenant >= 0) ar_outstanding[tenant]--;
        end
      end
      if (awvalid_i && awready_i) begin
        int tenant;
        tenant = tenant_of_addr(awaddr_i);
        if (tenant >= 0) aw_count[tenant]++;
      end

      // Responses, timed at the first beat and counted at the last
      if (rsp_tvalid_i && rsp_tready_i && int'(rsp_tid_i) < NumTenants) begin
        if (!in_response) first_cycle = cycle;
        if (rsp_tlast_i) begin
          sample_t sample;
          longint unsigned row;
          sample.tenant = int'(rsp_tid_i);
          sample.tag = rsp_tuser_i.tag;
          sample.addr = addr_of[rsp_tid_i][rsp_tuser_i.tag];
          sample.opcode = opcode_of[rsp_tid_i][rsp_tuser_i.tag];
          sample.accept_cycle = accept_cycle_of[rsp_tid_i][rsp_tuser_i.tag];
          sample.first_cycle = first_cycle;
          row = sample.addr >> 8;
          sample.miss = ar_cycle_of_row.exists(row) && ar_cycle_of_row[row] >= sample.accept_cycle &&
                        r_cycle_of_row.exists(row) && r_cycle_of_row[row] >= ar_cycle_of_row[row];
          sample.memory_cycles = sample.miss ? r_cycle_of_row[row] - ar_cycle_of_row[row] : 0;
          sample.block_cycles = first_cycle - sample.accept_cycle - sample.memory_cycles;
          if (keep_samples) samples[rsp_tid_i].push_back(sample);
          answered[rsp_tid_i]++;
        end
        in_response = !rsp_tlast_i;
      end
    end
  end

endmodule
