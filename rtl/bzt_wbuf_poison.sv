// Poison store

module bzt_wbuf_poison
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants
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

    // Clears, marked at their write and lifted at their done
    input poison_clear_t mark_i,
    input poison_clear_t clear_i,

    output err_evt_t [WbErrSources-1:0] err_o
);

  `include "bzt_assert.svh"

  localparam int unsigned Share = NumPoisonEntries / NumTenants;
  localparam int unsigned SlotIdxW = $clog2(NumPoisonEntries);
  localparam int unsigned Places = NumTenants + 1;
  localparam int unsigned PlaceAll = NumTenants;

  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [Places-1:0] place_set_t;

  logic [NumPoisonEntries-1:0] valid_d, valid_q;
  key_t [NumPoisonEntries-1:0] key_q;
  logic [NumTables-1:0] table_d, table_q;
  place_set_t [NumPoisonEntries-1:0] mark_d, mark_q;
  logic [NumTables-1:0] all_table_mark_d, all_table_mark_q;
  logic [NumTenants-1:0] place_table_mark_d, place_table_mark_q;
  table_t [NumTenants-1:0] place_table_d, place_table_q;
  logic probe_hit_q;
  err_evt_t [WbErrSources-1:0] err_d, err_q;

  place_set_t                        clear_place;
  place_set_t                        mark_place;
  logic       [NumPoisonEntries-1:0] cleared_valid;
  logic       [       NumTables-1:0] cleared_table;
  logic       [NumPoisonEntries-1:0] insert_match;
  logic       [NumPoisonEntries-1:0] insert_free;
  logic                              insert_present;
  logic                              insert_to_table;
  slot_idx_t                         insert_slot;
  tenant_t                           owner;
  logic                              write_slot;
  logic                              slot_hit;
  logic                              probe_hit;

  // Decode the places of a clear and of a mark
  always_comb begin
    for (int place = 0; place < NumTenants; place++) begin
      clear_place[place] = clear_i.valid && !clear_i.all && (clear_i.tenant == tenant_t'(place));
      mark_place[place]  = mark_i.valid && !mark_i.all && (mark_i.tenant == tenant_t'(place));
    end
    clear_place[PlaceAll] = clear_i.valid && clear_i.all;
    mark_place[PlaceAll]  = mark_i.valid && mark_i.all;
  end

  // Lift what the clear marked at its write
  always_comb begin
    cleared_valid = valid_q;
    cleared_table = table_q;
    for (int slot = 0; slot < NumPoisonEntries; slot++) begin
      if ((mark_q[slot] & clear_place) != '0) cleared_valid[slot] = 1'b0;
    end
    if (clear_place[PlaceAll]) cleared_table &= ~all_table_mark_q;
    for (int place = 0; place < NumTenants; place++) begin
      if (clear_place[place] && place_table_mark_q[place]) begin
        cleared_table[clear_i.table_id] = 1'b0;
      end
    end
  end

  // Insert into the owner's share or else poison the table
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
  assign insert_to_table = insert_i && (insert_match == '0) && !write_slot;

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

  // Mark the poison present at a clear's write. A poisoning after the mark,
  // also of a key or table already marked, unmarks it, because the write
  // that failed may postdate the clear's walk.
  always_comb begin
    mark_d = mark_q;
    all_table_mark_d = all_table_mark_q;
    place_table_mark_d = place_table_mark_q;
    place_table_d = place_table_q;

    for (int slot = 0; slot < NumPoisonEntries; slot++) begin
      mark_d[slot] = cleared_valid[slot] ? (mark_q[slot] & ~clear_place) : '0;
    end
    if (clear_place[PlaceAll]) all_table_mark_d = '0;
    place_table_mark_d &= ~clear_place[NumTenants-1:0];

    if (mark_i.valid) begin
      for (int slot = 0; slot < NumPoisonEntries; slot++) begin
        mark_d[slot] &= ~mark_place;
        if (cleared_valid[slot] && (mark_i.all || (key_q[slot].table_id == mark_i.table_id))) begin
          mark_d[slot] |= mark_place;
        end
      end
      if (mark_place[PlaceAll]) all_table_mark_d = cleared_table;
      for (int place = 0; place < NumTenants; place++) begin
        if (mark_place[place]) begin
          place_table_mark_d[place] = cleared_table[mark_i.table_id];
          place_table_d[place] = mark_i.table_id;
        end
      end
    end

    if (insert_i) begin
      for (int slot = 0; slot < NumPoisonEntries; slot++) begin
        if (insert_match[slot]) mark_d[slot] = '0;
      end
      if (write_slot) mark_d[insert_slot] = '0;
      if (insert_to_table) begin
        all_table_mark_d[insert_key_i.table_id] = 1'b0;
        for (int place = 0; place < NumTenants; place++) begin
          if (place_table_d[place] == insert_key_i.table_id) place_table_mark_d[place] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      table_q <= '0;
      mark_q <= '0;
      all_table_mark_q <= '0;
      place_table_mark_q <= '0;
      place_table_q <= '0;
      probe_hit_q <= 1'b0;
      err_q <= '0;
    end else begin
      valid_q <= valid_d;
      table_q <= table_d;
      mark_q <= mark_d;
      all_table_mark_q <= all_table_mark_d;
      place_table_mark_q <= place_table_mark_d;
      place_table_q <= place_table_d;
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
  `BZT_ASSERT(MarkPlaceInRange, mark_i.valid && !mark_i.all |-> 32'(mark_i.tenant) < NumTenants)
  `BZT_ASSERT(ClearPlaceInRange, clear_i.valid && !clear_i.all |-> 32'(clear_i.tenant) < NumTenants)
  for (genvar place = 0; place < NumTenants; place++) begin : g_place_checks
    `BZT_ASSERT(ClearOfMarkedTable, clear_place[place] |-> place_table_q[place] == clear_i.table_id)
  end

  for (genvar slot = 0; slot < NumPoisonEntries; slot++) begin : g_checks
    `BZT_ASSERT(MarkOnlyValid, (mark_q[slot] == '0) || valid_q[slot])
    for (genvar other = slot + 1; other < NumPoisonEntries; other++) begin : g_pairs
      `BZT_ASSERT(KeyStoredOnce,
                  !(valid_q[slot] && valid_q[other] && (key_q[slot] == key_q[other])))
    end
  end

endmodule
