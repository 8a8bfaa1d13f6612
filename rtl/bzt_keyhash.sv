// Key hash and descriptor check

module bzt_keyhash
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets
) (
    input logic clk_i,
    input logic rst_ni,

    // Request key
    input  slot_t                        slot_i,
    input  descriptor_t [ NumTables-1:0] desc_i,
    input  tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    output set_sel_t                     set_o,
    output key_info_t                    key_info_o,

    // Victim key
    input  victim_key_t victim_key_i,
    output victim_idx_t victim_idx_o
);

  `include "bzt_assert.svh"

  localparam int unsigned CounterSelW = $clog2(SketchCountersPerWord);
  localparam set_t SetMask = set_t'(NumSets - 1);

  typedef logic [SketchRows-1:0][SketchIdxW-1:0] sketch_hashes_t;

  // Region of one tenant in every hash row
  typedef struct packed {
    sketch_word_idx_t       base;
    logic [SketchLog2W-1:0] log2_words;
  } region_t;

  function automatic sketch_hashes_t sketch_hashes(key_t key);
    sketch_hashes_t hashes;
    hashes[0] = h3_sketch(key, H3_SKETCH0);
    hashes[1] = h3_sketch(key, H3_SKETCH1);
    hashes[2] = h3_sketch(key, H3_SKETCH2);
    hashes[3] = h3_sketch(key, H3_SKETCH3);
    return hashes;
  endfunction

  // Map hashes into a region: base word x 16 plus the hash modulo its size
  function automatic sketch_hashes_t region_index(sketch_hashes_t hashes, region_t region);
    sketch_hashes_t indices;
    sketch_idx_t    mask;
    for (int bit_index = 0; bit_index < int'(SketchIdxW); bit_index++) begin
      mask[bit_index] = bit_index < (int'(CounterSelW) + int'(region.log2_words));
    end
    for (int row = 0; row < int'(SketchRows); row++) begin
      indices[row] = {region.base, CounterSelW'(0)} + (hashes[row] & mask);
    end
    return indices;
  endfunction

  // Pad the tenant table to the full tenant count, so a 3-bit owner indexes it
  region_t [MaxTenants-1:0] regions;

  always_comb begin
    regions = '0;
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      regions[tenant].base = tenant_cfg_i[tenant].sketch_base;
      regions[tenant].log2_words = tenant_cfg_i[tenant].sketch_log2_words;
    end
  end

  // Only the region fields of the tenant configuration are used here
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      unused_cfg ^= ^{tenant_cfg_i[tenant].way_mask, tenant_cfg_i[tenant].weight,
          tenant_cfg_i[tenant].mshr_quota, tenant_cfg_i[tenant].rsp_quota,
          tenant_cfg_i[tenant].wb_quota, tenant_cfg_i[tenant].aging_window};
    end
  end

  // ---------------------------------------------------------------------------
  // Request, cycle S: hashes and descriptor read
  // ---------------------------------------------------------------------------

  slot_t          slot_q;
  set_t           set_hash_q;
  sketch_hashes_t sketch_hash_q;
  descriptor_t    desc_q;
  region_t        region_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      set_hash_q <= '0;
      sketch_hash_q <= '0;
      desc_q <= '0;
      region_q <= '0;
    end else begin
      slot_q <= slot_i;
      set_hash_q <= h3_set(slot_i.issue.key);
      sketch_hash_q <= sketch_hashes(slot_i.issue.key);
      desc_q <= desc_i[slot_i.issue.key.table_id];
      region_q <= regions[slot_i.issue.tenant];
    end
  end

  assign set_o.valid = slot_q.valid && slot_q.req_valid;
  assign set_o.set   = set_hash_q & SetMask;

  // ---------------------------------------------------------------------------
  // Request, cycle S+1: checks, address add and region add
  // ---------------------------------------------------------------------------

  key_info_t key_info_d;
  key_info_t key_info_q;
  row_t      slot_row;

  assign slot_row = slot_q.issue.key.row;

  always_comb begin
    key_info_d.valid = slot_q.valid && slot_q.req_valid;
    key_info_d.slot = slot_q;
    key_info_d.set = set_hash_q & SetMask;
    key_info_d.addr = {desc_q.base + row_addr_t'(slot_row), 8'h00};
    key_info_d.format = desc_q.format;
    key_info_d.sketch_idx = region_index(sketch_hash_q, region_q);

    // Check in priority order
    if (!desc_q.enable) key_info_d.check = KH_DISABLED;
    else if (desc_q.owner != slot_q.issue.tenant) key_info_d.check = KH_WRONG_OWNER;
    else if (row_count_t'(slot_row) >= desc_q.row_count) key_info_d.check = KH_ROW_RANGE;
    else key_info_d.check = KH_OK;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_info_q <= '0;
    else key_info_q <= key_info_d;
  end

  assign key_info_o = key_info_q;

  // ---------------------------------------------------------------------------
  // Victim, two stages like the request
  // ---------------------------------------------------------------------------

  logic           victim_valid_q;
  mshr_id_t       victim_mshr_q;
  sketch_hashes_t victim_hash_q;
  tenant_t        victim_owner_q;
  victim_idx_t    victim_idx_d;
  victim_idx_t    victim_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
      victim_mshr_q  <= '0;
      victim_hash_q  <= '0;
      victim_owner_q <= '0;
    end else begin
      victim_valid_q <= victim_key_i.valid;
      victim_mshr_q  <= victim_key_i.mshr_id;
      victim_hash_q  <= sketch_hashes(victim_key_i.key);
      victim_owner_q <= desc_i[victim_key_i.key.table_id].owner;
    end
  end

  // Read the owner's region one cycle after its descriptor, to keep the
  // 64-to-1 and 8-to-1 muxes out of one cycle with the add
  always_comb begin
    victim_idx_d.valid = victim_valid_q;
    victim_idx_d.mshr_id = victim_mshr_q;
    victim_idx_d.owner = victim_owner_q;
    victim_idx_d.sketch_idx = region_index(victim_hash_q, regions[victim_owner_q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) victim_idx_q <= '0;
    else victim_idx_q <= victim_idx_d;
  end

  assign victim_idx_o = victim_idx_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsInRange, (NumTenants > 0) && (NumTenants <= MaxTenants))
  `BZT_ASSERT_INIT(SetsPowerOfTwo,
                   (NumSets > 1) && (NumSets <= MaxSets) && ((NumSets & (NumSets - 1)) == 0))

  `BZT_ASSERT(RequestInSlot, slot_i.req_valid |-> slot_i.valid)
  `BZT_ASSERT(SlotSpacing, slot_i.valid |=> !slot_i.valid [* (SlotCycles - 1)])
  `BZT_ASSERT(VictimSpacing, victim_key_i.valid |=> !victim_key_i.valid [* (SlotCycles - 1)])
  `BZT_ASSERT(KeyInfoFollowsSet, set_o.valid |=> key_info_o.valid)
  `BZT_ASSERT(SetInRange, set_o.valid |-> 32'(set_o.set) < NumSets)
  `BZT_ASSERT_KNOWN(KnownSlot, slot_i.valid)
  `BZT_ASSERT_KNOWN(KnownVictimKey, victim_key_i.valid)
  `BZT_ASSERT_KNOWN(KnownKeyInfo, key_info_o.valid)
  `BZT_ASSERT_KNOWN(KnownVictimIdx, victim_idx_o.valid)

endmodule
