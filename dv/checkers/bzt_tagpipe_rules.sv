// Tag rules of tagpipe

module bzt_tagpipe_rules
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumWays = bzt_pkg::NumWays,
    parameter int unsigned NumMshrs = MaxMshrs
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input slot_t                             slot_i,
    input retire_t                           retire_i,
    input tenant_cfg_t     [ NumTenants-1:0] tenant_cfg_i,
    input mshr_cmd_t                         mshr_cmd_o,
    input logic                              ret_allocate,
    input way_mask_t       [    NumSets-1:0] valid_q,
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
  // Sets changed in the last cycle
  // ---------------------------------------------------------------------------

  // A key can only become resident twice in a set whose ways just changed,
  // so only those sets are compared, which keeps the simulator fast
  way_mask_t [NumSets-1:0] valid_prev_q;
  logic                    placed_q;
  set_idx_t                placed_set_q;
  logic                    alloc_q;
  logic      [NumSets-1:0] touched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q <= '0;
      placed_q     <= 1'b0;
      placed_set_q <= '0;
      alloc_q      <= 1'b0;
    end else begin
      valid_prev_q <= valid_q;
      placed_q     <= ret_allocate;
      placed_set_q <= set_idx_t'(retire_i.set);
      alloc_q      <= alloc;
    end
  end

  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      touched[set] = (valid_q[set] != valid_prev_q[set]) ||
                     (placed_q && (placed_set_q == set_idx_t'(set)));
    end
  end

  // ---------------------------------------------------------------------------
  // Rule terms
  // ---------------------------------------------------------------------------

  logic [NumSets-1:0] set_unique;
  logic [NumMshrs-1:0] pending_absent;
  logic                read_agrees;
  logic                alloc_key_free;
  logic                victim_key_free;
  logic                victim_way_free;
  logic                alloc_masked;
  logic                merge_target;
  way_mask_t           cmd_mask;

  // Check that a key sits in at most one way of a set. The set is a function
  // of the key, computed by keyhash, so this holds across sets too.
  always_comb begin
    set_unique = '1;
    for (int set = 0; set < NumSets; set++) begin
      if (touched[set]) begin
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
  end


  // Check that a pending key is not also resident, after an allocation or a
  // change of the ways
  always_comb begin
    pending_absent = '1;
    if (alloc_q || (touched != '0)) begin
      for (int entry = 0; entry < NumMshrs; entry++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (open_q[entry] && valid_q[open_set_q[entry]][way] &&
              (resident_q[open_set_q[entry]][way] == open_key_q[entry])) begin
            pending_absent[entry] = 1'b0;
          end
        end
      end
    end
  end


  // Check that the decision compares the resident keys
  always_comb begin
    read_agrees = 1'b1;
    for (int way = 0; way < NumWays; way++) begin
      if (valid_s2_q[way] && (keys[way] != resident_q[set_idx_t'(set_s2_q)][way])) begin
        read_agrees = 1'b0;
      end
    end
  end

  // Check an allocation against the open MSHRs and the reserved ways
  always_comb begin
    alloc_key_free  = 1'b1;
    victim_key_free = 1'b1;
    victim_way_free = 1'b1;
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

  `BZT_RULE(TagKeyInOneWay, &set_unique)
  `BZT_RULE(TagPendingNotResident, &pending_absent)
  `BZT_RULE(TagReadAgrees, !(slot_s2_q.valid && (slot_s2_q.req_valid || slot_s2_q.maint_valid)) ||
                           read_agrees)
  `BZT_RULE(TagAllocOneOpenPerKey, !alloc || alloc_key_free)
  `BZT_RULE(TagMergeIntoOpen, !merge || merge_target)
  `BZT_RULE(TagAllocInMask, !alloc || alloc_masked)
  `BZT_RULE(TagVictimNotPending, !alloc || victim_key_free)
  `BZT_RULE(TagVictimNotReserved, !alloc || victim_way_free)

endmodule
