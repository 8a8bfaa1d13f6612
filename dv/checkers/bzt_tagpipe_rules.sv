// Tag rules of tagpipe

module bzt_tagpipe_rules
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumWays = bzt_pkg::NumWays,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter bit FullCheck = 1'b0,
    parameter bit HashedSets = 1'b1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input slot_t                             slot_i,
    input retire_t                           retire_i,
    input tenant_cfg_t     [ NumTenants-1:0] tenant_cfg_i,
    input mshr_cmd_t                         mshr_cmd_o,
    input logic                              ret_allocate,
    input way_mask_t       [    NumSets-1:0] valid_q,
    input way_mask_t       [    NumSets-1:0] reserved_q,
    input slot_t                             slot_s2_q,
    input set_t                              set_s2_q,
    input way_mask_t                         valid_s2_q,
    input key_t            [    NumWays-1:0] keys
);

  `include "bzt_rules.svh"

  localparam int unsigned SetIdxW = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned MshrIdxW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1;

  typedef logic [SetIdxW-1:0] set_idx_t;
  typedef logic [MshrIdxW-1:0] mshr_idx_t;

  // ---------------------------------------------------------------------------
  // Resident keys, as written by retirements
  // ---------------------------------------------------------------------------

  // The tag RAM is written three cycles after the retirement takes effect,
  // so the rules read the key placed at the retirement instead
  key_t [NumSets-1:0][NumWays-1:0] resident_q;
  logic                            retire_take;

  assign retire_take = slot_i.valid && retire_i.valid;

  always_ff @(posedge clk_i) begin
    if (ret_allocate) resident_q[set_idx_t'(retire_i.set)][retire_i.way] <= retire_i.key;
  end

  // ---------------------------------------------------------------------------
  // Open MSHRs, from their allocation to the slot that retires them
  // ---------------------------------------------------------------------------

  logic [NumMshrs-1:0] open_q;
  key_t [NumMshrs-1:0] open_key_q;
  logic [NumMshrs-1:0] open_has_way_q;
  set_idx_t [NumMshrs-1:0] open_set_q;
  way_t [NumMshrs-1:0] open_way_q;
  logic                   alloc;
  logic                   merge;
  mshr_idx_t              cmd_id;

  assign alloc  = mshr_cmd_o.valid && (mshr_cmd_o.cmd == MSHR_CMD_ALLOC);
  assign merge  = mshr_cmd_o.valid && (mshr_cmd_o.cmd == MSHR_CMD_MERGE);
  assign cmd_id = mshr_idx_t'(mshr_cmd_o.mshr_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (retire_take) open_q[mshr_idx_t'(retire_i.mshr_id)] <= 1'b0;
      if (alloc) open_q[cmd_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      open_key_q[cmd_id]     <= mshr_cmd_o.key;
      open_has_way_q[cmd_id] <= mshr_cmd_o.has_way;
      open_set_q[cmd_id]     <= set_idx_t'(mshr_cmd_o.set);
      open_way_q[cmd_id]     <= mshr_cmd_o.way;
    end
  end

  // Way masks as seen by the decision, one cycle before its outputs
  way_mask_t [NumTenants-1:0] mask_q;

  always_ff @(posedge clk_i) begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      mask_q[tenant] <= tenant_cfg_i[tenant].way_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Placed keys
  // ---------------------------------------------------------------------------

  // The tag RAM takes a placed key three cycles after the retirement
  localparam int unsigned RamLag = 4;

  logic     [RamLag-1:0] placed_q;
  set_idx_t [RamLag-1:0] placed_set_q;
  way_t     [RamLag-1:0] placed_way_q;
  logic                  alloc_q;
  logic                  retired_q;
  mshr_idx_t             alloc_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q     <= '0;
      placed_set_q <= '0;
      placed_way_q <= '0;
      alloc_q      <= 1'b0;
      retired_q    <= 1'b0;
      alloc_id_q   <= '0;
    end else begin
      placed_q     <= {placed_q[RamLag-2:0], ret_allocate};
      placed_set_q <= {placed_set_q[RamLag-2:0], set_idx_t'(retire_i.set)};
      placed_way_q <= {placed_way_q[RamLag-2:0], retire_i.way};
      alloc_q      <= alloc;
      retired_q    <= retire_take;
      alloc_id_q   <= cmd_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Rule terms
  // ---------------------------------------------------------------------------

  localparam way_mask_t WaysBuilt = way_mask_t'((64'd1 << NumWays) - 1);
  localparam int unsigned ReservedW = $clog2(NumSets * NumWays + 1);

  logic                 sets_unique;
  logic                 pending_absent;
  logic                 read_agrees;
  logic                 alloc_key_free;
  logic                 victim_key_free;
  logic                 victim_way_free;
  logic                 alloc_masked;
  logic                 merge_target;
  way_mask_t            cmd_mask;
  logic                 open_keys_unique;
  logic                 open_ways_unique;
  logic                 open_ways_reserved;
  logic [ReservedW-1:0] reserved_count;
  logic [ReservedW-1:0] open_way_count;
  logic                 sets_in_ram;
  logic                 ways_built;
  logic                 sets_hashed;
  logic                 open_hashed;
  logic                 open_changed;

  // Check that the decision compares the resident keys
  always_comb begin
    read_agrees = 1'b1;
    for (int way = 0; way < NumWays; way++) begin
      if (valid_s2_q[way] && (keys[way] != resident_q[set_idx_t'(set_s2_q)][way])) begin
        read_agrees = 1'b0;
      end
    end
  end

  if (FullCheck) begin : g_full

    // The proofs compare every set and every MSHR in every cycle, because an
    // induction step starts from any state
    logic [NumSets-1:0]  set_unique;
    logic [NumMshrs-1:0] pending_clear;
    logic [NumSets-1:0]  ram_agrees;
    logic [NumSets-1:0]  resident_hashed;

    assign sets_unique    = &set_unique;
    assign pending_absent = &pending_clear;
    assign sets_in_ram    = &ram_agrees;
    assign sets_hashed    = &resident_hashed;
    assign open_changed   = 1'b1;

    // Check that a key sits in at most one way of a set. The set is a
    // function of the key, computed by keyhash, so this holds across sets too.
    always_comb begin
      set_unique = '1;
      for (int set = 0; set < NumSets; set++) begin
        for (int first = 0; first < NumWays; first++) begin
          for (int second = first + 1; second < NumWays; second++) begin
            if (valid_q[set][first] && valid_q[set][second] &&
                (resident_q[set][first] == resident_q[set][second])) begin
              set_unique[set] = 1'b0;
            end
          end
        end
      end
    end

    // Check that a pending key is not also resident
    always_comb begin
      pending_clear = '1;
      for (int entry = 0; entry < NumMshrs; entry++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (open_q[entry] && valid_q[open_set_q[entry]][way] &&
              (resident_q[open_set_q[entry]][way] == open_key_q[entry])) begin
            pending_clear[entry] = 1'b0;
          end
        end
      end
    end

    // Read the tag RAM's words in place, because Yosys does not pass a
    // memory through a port
    key_t [NumSets-1:0][NumWays-1:0] ram_keys;

    always_comb begin
      for (int set = 0; set < NumSets; set++) begin
        ram_keys[set] = bzt_tagpipe.u_tag_ram.g_flops.mem_q[set];
      end
    end

    // Check that the tag RAM holds the resident keys, except for a placed key
    // not yet written
    logic ram_pending;

    always_comb begin
      ram_agrees  = '1;
      ram_pending = 1'b0;
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          ram_pending = 1'b0;
          for (int age = 0; age < RamLag - 1; age++) begin
            if (placed_q[age] && (placed_set_q[age] == set_idx_t'(set)) &&
                (placed_way_q[age] == way_t'(way))) begin
              ram_pending = 1'b1;
            end
          end
          if (valid_q[set][way] && !ram_pending &&
              (ram_keys[set][way] != resident_q[set][way])) begin
            ram_agrees[set] = 1'b0;
          end
        end
      end
    end

    // Check that every resident or pending key sits in the set its hash
    // selects, where the block hashes keys to sets
    always_comb begin
      resident_hashed = '1;
      open_hashed     = 1'b1;
      if (HashedSets) begin
        for (int set = 0; set < NumSets; set++) begin
          for (int way = 0; way < NumWays; way++) begin
            if (valid_q[set][way] &&
                (set_idx_t'(h3_set(resident_q[set][way])) != set_idx_t'(set))) begin
              resident_hashed[set] = 1'b0;
            end
          end
        end
        for (int entry = 0; entry < NumMshrs; entry++) begin
          if (open_q[entry] && (set_idx_t'(h3_set(open_key_q[entry])) != open_set_q[entry])) begin
            open_hashed = 1'b0;
          end
        end
      end
    end

    // Check that open MSHRs have distinct keys and distinct ways, and count
    // the reserved ways
    always_comb begin
      open_keys_unique = 1'b1;
      open_ways_unique = 1'b1;
      reserved_count   = '0;
      for (int first = 0; first < NumMshrs; first++) begin
        for (int second = first + 1; second < NumMshrs; second++) begin
          if (open_q[first] && open_q[second]) begin
            if (open_key_q[first] == open_key_q[second]) open_keys_unique = 1'b0;
            if (open_has_way_q[first] && open_has_way_q[second] &&
                (open_set_q[first] == open_set_q[second]) &&
                (open_way_q[first] == open_way_q[second])) begin
              open_ways_unique = 1'b0;
            end
          end
        end
      end
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          reserved_count = reserved_count + ReservedW'(reserved_q[set][way]);
        end
      end
      ways_built = 1'b1;
      for (int set = 0; set < NumSets; set++) begin
        if (((valid_q[set] | reserved_q[set]) & ~WaysBuilt) != '0) ways_built = 1'b0;
      end
    end

  end else begin : g_sim

    // The simulator checks a set only in the cycle after its valid ways change
    // or a key is placed in it or written to the RAM, and an MSHR only in the
    // cycle after its allocation or a change of its set. The terms of a set or
    // an MSHR change only in those cycles, and a retirement can only clear a
    // term, so the first violation falls in the same cycle as in the full check.
    way_mask_t [NumSets-1:0]   valid_prev_q;
    way_mask_t [NumSets-1:0]   reserved_prev_q;
    logic      [ReservedW-1:0] reserved_count_q;
    logic                      valid_changed;
    logic                      reserved_changed;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_prev_q     <= '0;
        reserved_prev_q  <= '0;
        reserved_count_q <= '0;
      end else begin
        valid_prev_q     <= valid_q;
        reserved_prev_q  <= reserved_q;
        reserved_count_q <= reserved_count;
      end
    end

    // Find whether any set changed, and check the unbuilt ways
    always_comb begin
      valid_changed    = 1'b0;
      reserved_changed = 1'b0;
      ways_built       = 1'b1;
      for (int set = 0; set < NumSets; set++) begin
        if (valid_q[set] != valid_prev_q[set]) valid_changed = 1'b1;
        if (reserved_q[set] != reserved_prev_q[set]) reserved_changed = 1'b1;
        if (((valid_q[set] | reserved_q[set]) & ~WaysBuilt) != '0) ways_built = 1'b0;
      end
    end

    assign open_changed = alloc_q || retired_q || reserved_changed;

    // Check the sets of the last placements, or every set whose valid ways
    // changed, for keys in two ways, the tag RAM and the hash
    always_comb begin
      sets_unique = 1'b1;
      sets_in_ram = 1'b1;
      sets_hashed = 1'b1;
      if (valid_changed || placed_q[0] || placed_q[RamLag-1]) begin
        for (int set = 0; set < NumSets; set++) begin
          automatic logic touched = (valid_q[set] != valid_prev_q[set]) ||
                                    (placed_q[0] && (placed_set_q[0] == set_idx_t'(set)));
          automatic logic ram_touched = touched ||
                                        (placed_q[RamLag-1] && (placed_set_q[RamLag-1] == set_idx_t'(set)));
          if (touched) begin
            for (int first = 0; first < NumWays; first++) begin
              for (int second = first + 1; second < NumWays; second++) begin
                if (valid_q[set][first] && valid_q[set][second] &&
                    (resident_q[set][first] == resident_q[set][second])) begin
                  sets_unique = 1'b0;
                end
              end
              if (HashedSets && valid_q[set][first] &&
                  (set_idx_t'(h3_set(resident_q[set][first])) != set_idx_t'(set))) begin
                sets_hashed = 1'b0;
              end
            end
          end
          if (ram_touched) begin
            automatic key_t [NumWays-1:0] ram_word = bzt_tagpipe.u_tag_ram.g_flops.mem_q[set];
            for (int way = 0; way < NumWays; way++) begin
              automatic logic ram_pending = 1'b0;
              for (int age = 0; age < RamLag - 1; age++) begin
                if (placed_q[age] && (placed_set_q[age] == set_idx_t'(set)) &&
                    (placed_way_q[age] == way_t'(way))) begin
                  ram_pending = 1'b1;
                end
              end
              if (valid_q[set][way] && !ram_pending && (ram_word[way] != resident_q[set][way])) begin
                sets_in_ram = 1'b0;
              end
            end
          end
        end
      end
    end

    // Check that a pending key is not also resident, for the MSHR allocated
    // in the last cycle and the MSHRs of a set that changed
    always_comb begin
      pending_absent = 1'b1;
      if (alloc_q || placed_q[0] || valid_changed) begin
        for (int entry = 0; entry < NumMshrs; entry++) begin
          if (open_q[entry] &&
              ((alloc_q && (mshr_idx_t'(entry) == alloc_id_q)) ||
               (placed_q[0] && (open_set_q[entry] == placed_set_q[0])) ||
               (valid_q[open_set_q[entry]] != valid_prev_q[open_set_q[entry]]))) begin
            for (int way = 0; way < NumWays; way++) begin
              if (valid_q[open_set_q[entry]][way] &&
                  (resident_q[open_set_q[entry]][way] == open_key_q[entry])) begin
                pending_absent = 1'b0;
              end
            end
          end
        end
      end
    end

    // Check the MSHR allocated in the last cycle against the others
    always_comb begin
      open_keys_unique = 1'b1;
      open_ways_unique = 1'b1;
      open_hashed      = 1'b1;
      if (alloc_q && open_q[alloc_id_q]) begin
        for (int other = 0; other < NumMshrs; other++) begin
          if (open_q[other] && (mshr_idx_t'(other) != alloc_id_q)) begin
            if (open_key_q[other] == open_key_q[alloc_id_q]) open_keys_unique = 1'b0;
            if (open_has_way_q[other] && open_has_way_q[alloc_id_q] &&
                (open_set_q[other] == open_set_q[alloc_id_q]) &&
                (open_way_q[other] == open_way_q[alloc_id_q])) begin
              open_ways_unique = 1'b0;
            end
          end
        end
        if (HashedSets &&
            (set_idx_t'(h3_set(open_key_q[alloc_id_q])) != open_set_q[alloc_id_q])) begin
          open_hashed = 1'b0;
        end
      end
    end

    // Count the reserved ways from the last count and the changed sets
    always_comb begin
      reserved_count = reserved_count_q;
      if (reserved_changed) begin
        for (int set = 0; set < NumSets; set++) begin
          if (reserved_q[set] != reserved_prev_q[set]) begin
            reserved_count = reserved_count + ReservedW'($countones(reserved_q[set])) -
                             ReservedW'($countones(reserved_prev_q[set]));
          end
        end
      end
    end


  end

  // Check that every open MSHR has its way reserved, and count them
  always_comb begin
    open_ways_reserved = 1'b1;
    open_way_count     = '0;
    if (open_changed) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (open_q[entry] && open_has_way_q[entry]) begin
          open_way_count = open_way_count + 1'b1;
          if ((32'(open_way_q[entry]) >= NumWays) ||
              !reserved_q[open_set_q[entry]][open_way_q[entry]]) begin
            open_ways_reserved = 1'b0;
          end
        end
      end
    end
  end

  // Check an allocation against the open MSHRs and the reserved ways
  always_comb begin
    alloc_key_free  = 1'b1;
    victim_key_free = 1'b1;
    victim_way_free = 1'b1;
    if (alloc) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (open_q[entry] && (open_key_q[entry] == mshr_cmd_o.key)) alloc_key_free = 1'b0;
        if (open_q[entry] && mshr_cmd_o.victim_valid &&
            (open_key_q[entry] == mshr_cmd_o.victim_key)) begin
          victim_key_free = 1'b0;
        end
        if (open_q[entry] && open_has_way_q[entry] && mshr_cmd_o.has_way &&
            (open_set_q[entry] == set_idx_t'(mshr_cmd_o.set)) &&
            (open_way_q[entry] == mshr_cmd_o.way)) begin
          victim_way_free = 1'b0;
        end
      end
    end
    cmd_mask = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (mshr_cmd_o.tenant == tenant_t'(tenant)) cmd_mask = mask_q[tenant];
    end
    alloc_masked = !mshr_cmd_o.has_way ||
                   ((32'(mshr_cmd_o.way) < NumWays) && cmd_mask[mshr_cmd_o.way]);
    merge_target = open_q[cmd_id] && (open_key_q[cmd_id] == mshr_cmd_o.key);
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  `BZT_RULE(TagKeyInOneWay, sets_unique)
  `BZT_RULE(TagPendingNotResident, pending_absent)
  `BZT_RULE(TagReadAgrees, !(slot_s2_q.valid && (slot_s2_q.req_valid || slot_s2_q.maint_valid)) ||
                           read_agrees)
  `BZT_RULE(TagAllocOneOpenPerKey, !alloc || alloc_key_free)
  `BZT_RULE(TagMergeIntoOpen, !merge || merge_target)
  `BZT_RULE(TagAllocInMask, !alloc || alloc_masked)
  `BZT_RULE(TagVictimNotPending, !alloc || victim_key_free)
  `BZT_RULE(TagVictimNotReserved, !alloc || victim_way_free)

  // Invariants that make the rules inductive
  `BZT_RULE(TagRamHoldsResident, sets_in_ram)
  `BZT_RULE(TagOneOpenPerKey, open_keys_unique)
  `BZT_RULE(TagOpenWaysDistinct, open_ways_unique)
  `BZT_RULE(TagOpenWayReserved, open_ways_reserved)
  `BZT_RULE(TagReservedByOpen, !open_changed || (reserved_count == open_way_count))
  `BZT_RULE(TagOnlyBuiltWays, ways_built)
  `BZT_RULE(TagResidentInHashedSet, sets_hashed)
  `BZT_RULE(TagOpenInHashedSet, open_hashed)

endmodule
