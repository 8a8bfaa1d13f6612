// Poison store

module bzt_wbuf_poison
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants  = MaxTenants,
    parameter int unsigned NumTrackers = MaxTrackers
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input descriptor_t [NumTables-1:0] desc_i,

    // Keys of failed and suppressed writes
    input logic insert_i,
    input key_t insert_key_i,
    input logic insert_suppr_i,

    // Key probes
    input  key_t          slot_key_i,
    output logic          slot_poisoned_o,
    input  poison_probe_t probe_i,
    output logic          probe_hit_o,

    // Clear behind the writes pending at the request
    input poison_clear_t                   clear_i,
    input logic          [NumTrackers-1:0] trk_busy_i,
    input table_t        [NumTrackers-1:0] trk_table_i,

    output err_evt_t [WbErrSources-1:0] err_o
);

  `include "bzt_assert.svh"

  localparam int unsigned Share = NumPoisonEntries / NumTenants;
  localparam int unsigned SlotIdxW = $clog2(NumPoisonEntries);

  typedef logic [SlotIdxW-1:0] slot_idx_t;

  logic [NumPoisonEntries-1:0] valid_d, valid_q;
  key_t [NumPoisonEntries-1:0] key_q;
  logic [NumTables-1:0] table_d, table_q;
  logic [NumTables-1:0] clear_tables_d, clear_tables_q;
  logic [NumTrackers-1:0] snapshot_d, snapshot_q;
  logic probe_hit_q;
  err_evt_t [WbErrSources-1:0] err_d, err_q;

  logic      [       NumTables-1:0] request_tables;
  logic      [     NumTrackers-1:0] request_snapshot;
  logic                             apply;
  logic      [NumPoisonEntries-1:0] cleared_valid;
  logic      [       NumTables-1:0] cleared_table;
  logic      [NumPoisonEntries-1:0] insert_match;
  logic      [NumPoisonEntries-1:0] insert_free;
  logic                             insert_present;
  slot_idx_t                        insert_slot;
  tenant_t                          owner;
  logic                             write_slot;
  logic                             slot_hit;
  logic                             probe_hit;

  // Decode a clear request and the writes it waits for
  always_comb begin
    request_tables   = '0;
    request_snapshot = '0;
    if (clear_i.valid) begin
      if (clear_i.all) request_tables = '1;
      else request_tables[clear_i.table_id] = 1'b1;
      for (int trk = 0; trk < NumTrackers; trk++) begin
        request_snapshot[trk] = trk_busy_i[trk] && request_tables[trk_table_i[trk]];
      end
    end
  end

  // Apply a clear once the writes pending at its request have completed
  assign apply = (clear_tables_q != '0) && (snapshot_q == '0);

  always_comb begin
    cleared_valid = valid_q;
    cleared_table = table_q;
    if (apply) begin
      cleared_table = table_q & ~clear_tables_q;
      for (int slot = 0; slot < NumPoisonEntries; slot++) begin
        if (clear_tables_q[key_q[slot].table_id]) cleared_valid[slot] = 1'b0;
      end
    end
  end

  assign clear_tables_d = (apply ? '0 : clear_tables_q) | request_tables;
  assign snapshot_d = (snapshot_q & trk_busy_i) | request_snapshot;

  // Insert after the clear, into the owner's share or else poison the table
  assign owner = desc_i[insert_key_i.table_id].owner;

  always_comb begin
    for (int slot = 0; slot < NumPoisonEntries; slot++) begin
      insert_match[slot] = cleared_valid[slot] && (key_q[slot] == insert_key_i);
      insert_free[slot]  = !cleared_valid[slot] && (32'(slot) / Share == 32'(owner));
    end
    insert_present = (insert_match != '0) || cleared_table[insert_key_i.table_id];
    insert_slot = '0;
    for (int slot = NumPoisonEntries - 1; slot >= 0; slot--) begin
      if (insert_free[slot]) insert_slot = slot_idx_t'(slot);
    end
  end

  assign write_slot = insert_i && !insert_present && (insert_free != '0);

  always_comb begin
    valid_d = cleared_valid;
    table_d = cleared_table;
    err_d   = '0;
    if (insert_i) begin
      err_d[0] = '{
          valid: 1'b1,
          code: insert_suppr_i ? ERR_WRITE_SUPPR : ERR_WRITE,
          tenant: owner,
          key: insert_key_i
      };
      if (write_slot) begin
        valid_d[insert_slot] = 1'b1;
      end else if (!insert_present) begin
        table_d[insert_key_i.table_id] = 1'b1;
        err_d[1] = '{valid: 1'b1, code: ERR_POISON_FULL, tenant: owner, key: insert_key_i};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      table_q <= '0;
      clear_tables_q <= '0;
      snapshot_q <= '0;
      probe_hit_q <= 1'b0;
      err_q <= '0;
    end else begin
      valid_q <= valid_d;
      table_q <= table_d;
      clear_tables_q <= clear_tables_d;
      snapshot_q <= snapshot_d;
      probe_hit_q <= probe_i.valid && probe_hit;
      err_q <= err_d;
    end
  end

  // Keys need no reset, valid qualifies them
  always_ff @(posedge clk_i) begin
    if (write_slot) key_q[insert_slot] <= insert_key_i;
  end

  // Look up the slot's key and the held AR's key

  always_comb begin
    slot_hit  = table_q[slot_key_i.table_id];
    probe_hit = table_q[probe_i.key.table_id];
    for (int slot = 0; slot < NumPoisonEntries; slot++) begin
      slot_hit |= valid_q[slot] && (key_q[slot] == slot_key_i);
      probe_hit |= valid_q[slot] && (key_q[slot] == probe_i.key);
    end
  end

  assign slot_poisoned_o = slot_hit;
  assign probe_hit_o = probe_hit_q;
  assign err_o = err_q;

  `BZT_ASSERT_INIT(ShareWhole, (Share >= 1) && (Share * NumTenants <= NumPoisonEntries))
  `BZT_ASSERT(InsertOwnerInRange, insert_i |-> 32'(owner) < NumTenants)

  for (genvar slot = 0; slot < NumPoisonEntries; slot++) begin : g_checks
    for (genvar other = slot + 1; other < NumPoisonEntries; other++) begin : g_pairs
      `BZT_ASSERT(KeyStoredOnce,
                  !(valid_q[slot] && valid_q[other] && (key_q[slot] == key_q[other])))
    end
  end

endmodule
