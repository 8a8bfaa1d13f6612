// Flush and invalidate control

module bzt_maint
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumTrackers = MaxTrackers,
    parameter int unsigned NumEffects = 4,
    parameter bit Training = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands and status to csr
    input  maint_cmd_t                   cmd_i,
    output logic       [MaintPlaces-1:0] busy_o,
    output logic                         walk_o,
    output logic       [MaintPlaces-1:0] done_o,

    // Request accounting
    output logic    [NumTenants-1:0] epoch_o,
    input  logic    [NumTenants-1:0] accept_i,
    input  effect_t [NumEffects-1:0] effect_i,

    // Set walk
    output logic            slot_req_o,
    input  slot_t           slot_i,
    output maint_step_t     step_o,
    input  maint_step_ack_t step_ack_i,

    // Writes pending at the end of a walk
    input logic        [NumTrackers-1:0] trk_busy_i,
    input write_done_t                   write_done_i
);

  `include "bzt_assert.svh"

  // Requests of one tenant in flight: its queue plus every response row
  localparam int unsigned CountW = $clog2(ReqQueueDepth + MaxRespRows + 1) + 1;
  localparam int unsigned EffectW = RidW + 1;
  localparam int unsigned DecW = EffectW + $clog2(NumEffects + 1);
  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1;
  localparam int unsigned PlaceIdxW = $clog2(MaintPlaces);
  localparam int unsigned SetIdxW = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned TrkIdxW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [PlaceIdxW-1:0] place_idx_t;

  typedef enum logic [2:0] {
    PlaceIdle,
    PlaceWait,
    PlaceQueued,
    PlaceWalk,
    PlaceSnap,
    PlaceDrain
  } place_state_e;

  typedef struct packed {
    maint_op_e    op;
    maint_scope_e scope;
    table_t       table_id;
    tenant_t      tenant;
  } place_cmd_t;

  // ---------------------------------------------------------------------------
  // Epochs and request counts
  // ---------------------------------------------------------------------------

  logic [NumTenants-1:0] epoch_d, epoch_q;
  count_t [NumTenants-1:0][1:0] count_d, count_q;
  effect_t [NumEffects-1:0]                effect_q;
  logic    [NumTenants-1:0][1:0][DecW-1:0] dec;
  logic    [NumTenants-1:0]                old_busy;
  logic    [NumTenants-1:0]                flip;

  // Register effects to keep the adders off the input paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      effect_q <= '0;
    end else begin
      effect_q <= effect_i;
    end
  end

  // Sum the effects per tenant and epoch
  always_comb begin
    dec = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        for (int source = 0; source < NumEffects; source++) begin
          if (effect_q[source].valid && (32'(effect_q[source].tenant) == tenant) &&
              (effect_q[source].epoch == epoch[0])) begin
            dec[tenant][epoch] = dec[tenant][epoch] + DecW'(effect_q[source].count);
          end
        end
      end
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        count_d[tenant][epoch] = count_q[tenant][epoch] - count_t'(dec[tenant][epoch]);
        if (accept_i[tenant] && (epoch_q[tenant] == epoch[0])) begin
          count_d[tenant][epoch] = count_d[tenant][epoch] + 1'b1;
        end
      end
      old_busy[tenant] = (count_q[tenant][!epoch_q[tenant]] != '0);
    end
  end

  assign epoch_d = epoch_q ^ flip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      count_q <= '0;
    end else begin
      epoch_q <= epoch_d;
      count_q <= count_d;
    end
  end

  assign epoch_o = epoch_q;

  // ---------------------------------------------------------------------------
  // Places
  // ---------------------------------------------------------------------------

  place_state_e [MaintPlaces-1:0] state_d, state_q;
  place_cmd_t [MaintPlaces-1:0] place_cmd_q;
  logic [MaintPlaces-1:0][NumTenants-1:0] pending_d, pending_q;
  logic [MaintPlaces-1:0][MaintPlaces-1:0] before_d, before_q;
  logic [MaintPlaces-1:0][NumTrackers-1:0] snapshot_d, snapshot_q;
  logic [MaintPlaces-1:0] done_d, done_q;
  logic [MaintPlaces-1:0] place_valid;
  logic [MaintPlaces-1:0] cmd_place;
  logic [ NumTenants-1:0] cmd_scope;
  logic [ NumTenants-1:0] arriving;
  logic [MaintPlaces-1:0] queued;
  logic [MaintPlaces-1:0] walking;
  logic [MaintPlaces-1:0] wait_end;
  logic [MaintPlaces-1:0] first;
  logic [NumTrackers-1:0] done_mask;
  logic                   cmd_take;

  // Build the mask of places this size has
  always_comb begin
    for (int place = 0; place < int'(MaintPlaces); place++) begin
      place_valid[place] = (place < int'(NumTenants)) || (place == int'(MaintPlaceAll));
    end
  end

  // Decode the command's place and tenants
  always_comb begin
    cmd_place = '0;
    cmd_scope = '0;
    if (cmd_i.scope == SCOPE_ALL) begin
      cmd_place[MaintPlaceAll] = 1'b1;
      cmd_scope = '1;
    end else begin
      cmd_place[PlaceIdxW'(cmd_i.tenant)]  = 1'b1;
      cmd_scope[TenantIdxW'(cmd_i.tenant)] = 1'b1;
    end
  end

  assign cmd_take = cmd_i.valid;
  assign flip = cmd_take ? cmd_scope : '0;

  // Show a place busy in the cycle a command of another place overlapping
  // its scope arrives, while the tenants it flips still have requests. csr
  // decides a refusal from this cycle, before the epochs have flipped.
  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      arriving[tenant] = flip[tenant] &&
                         ((count_q[tenant][epoch_q[tenant]] != '0) || accept_i[tenant]);
    end
  end

  for (genvar tenant = 0; tenant < MaxTenants; tenant++) begin : g_tenant_busy
    if (tenant < NumTenants) begin : g_used
      assign busy_o[tenant] = (state_q[tenant] != PlaceIdle) || old_busy[tenant] ||
                              (arriving[tenant] && !cmd_place[tenant]);
    end else begin : g_absent
      assign busy_o[tenant] = 1'b0;
    end
  end
  assign busy_o[MaintPlaceAll] = (state_q[MaintPlaceAll] != PlaceIdle) || (old_busy != '0) ||
                                 ((arriving != '0) && !cmd_place[MaintPlaceAll]);

  // Find queued places and the oldest among them
  always_comb begin
    for (int place = 0; place < int'(MaintPlaces); place++) begin
      queued[place]  = (state_q[place] == PlaceQueued);
      walking[place] = (state_q[place] == PlaceWalk);
    end
    for (int place = 0; place < int'(MaintPlaces); place++) begin
      first[place] = queued[place] && ((before_q[place] & queued) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  logic walk_active_d, walk_active_q;
  place_idx_t walk_place_d, walk_place_q;
  logic [SetIdxW-1:0] set_d, set_q;
  logic step_busy_d, step_busy_q;
  logic       walk_start;
  logic       walk_end;
  place_idx_t start_place;
  logic       step_taken;
  logic       step_done;

  always_comb begin
    start_place = '0;
    for (int place = MaintPlaces - 1; place >= 0; place--) begin
      if (first[place]) start_place = place_idx_t'(place);
    end
  end

  assign walk_start = !walk_active_q && (first != '0);
  assign step_taken = slot_i.valid && slot_i.maint_valid;
  assign step_done  = step_ack_i.valid && !step_ack_i.revisit;
  assign walk_end   = step_done && (32'(set_q) == NumSets - 1);

  always_comb begin
    walk_active_d = walk_active_q;
    walk_place_d = walk_place_q;
    set_d = set_q;
    step_busy_d = step_busy_q;
    if (walk_start) begin
      walk_active_d = 1'b1;
      walk_place_d = start_place;
      set_d = '0;
    end
    if (step_taken) begin
      step_busy_d = 1'b1;
    end
    if (step_ack_i.valid) begin
      step_busy_d = 1'b0;
      if (walk_end) begin
        walk_active_d = 1'b0;
      end else if (step_done) begin
        set_d = set_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_place_q <= '0;
      set_q <= '0;
      step_busy_q <= 1'b0;
    end else begin
      walk_active_q <= walk_active_d;
      walk_place_q <= walk_place_d;
      set_q <= set_d;
      step_busy_q <= step_busy_d;
    end
  end

  assign slot_req_o = walk_active_q && !step_busy_q;
  assign walk_o = walk_active_q;

  // Select the walking place's command
  always_comb begin
    step_o = '0;
    for (int place = 0; place < int'(MaintPlaces); place++) begin
      if (walk_place_q == place_idx_t'(place)) begin
        step_o.op = place_cmd_q[place].op;
        step_o.scope = place_cmd_q[place].scope;
        step_o.table_id = place_cmd_q[place].table_id;
        step_o.tenant = place_cmd_q[place].tenant;
      end
    end
    step_o.set = set_t'(set_q);
  end

  // ---------------------------------------------------------------------------
  // Place state
  // ---------------------------------------------------------------------------

  always_comb begin
    done_mask = '0;
    if (Training && write_done_i.valid) begin
      done_mask[TrkIdxW'(write_done_i.trk_id)] = 1'b1;
    end
  end

  always_comb begin
    state_d = state_q;
    pending_d = pending_q;
    before_d = before_q;
    snapshot_d = snapshot_q;
    done_d = '0;
    wait_end = '0;

    for (int place = 0; place < int'(MaintPlaces); place++) begin
      // Drop tenants whose old epoch has drained
      pending_d[place] = pending_q[place] & old_busy;

      unique case (state_q[place])
        PlaceIdle: begin
          if (cmd_take && cmd_place[place]) begin
            state_d[place]   = PlaceWait;
            pending_d[place] = cmd_scope;
          end
        end
        PlaceWait: begin
          if ((pending_q[place] & old_busy) == '0) begin
            state_d[place]  = PlaceQueued;
            wait_end[place] = 1'b1;
          end
        end
        PlaceQueued: begin
          if (walk_start && (start_place == place_idx_t'(place))) begin
            state_d[place] = PlaceWalk;
          end
        end
        PlaceWalk: begin
          if (walk_end) begin
            state_d[place] = PlaceSnap;
          end
        end
        PlaceSnap: begin
          // Take the writes one cycle after the last step's decision, so a
          // write-back allocated at that decision is included
          if (Training) begin
            state_d[place] = PlaceDrain;
            snapshot_d[place] = trk_busy_i & ~done_mask;
          end else begin
            state_d[place] = PlaceIdle;
            done_d[place]  = 1'b1;
          end
        end
        PlaceDrain: begin
          snapshot_d[place] = snapshot_q[place] & trk_busy_i & ~done_mask;
          if (snapshot_q[place] == '0) begin
            state_d[place] = PlaceIdle;
            done_d[place]  = 1'b1;
          end
        end
        default: state_d[place] = PlaceIdle;
      endcase
    end

    // Order the places by the end of their waits, lower index first. A
    // place that joins the queue is after every place already in it, so its
    // column is cleared of the previous round's order.
    for (int place = 0; place < int'(MaintPlaces); place++) begin
      if (wait_end[place]) begin
        for (int other = 0; other < int'(MaintPlaces); other++) begin
          before_d[other][place] = 1'b0;
        end
      end
    end
    for (int place = 0; place < int'(MaintPlaces); place++) begin
      if (wait_end[place]) begin
        for (int other = 0; other < int'(MaintPlaces); other++) begin
          before_d[place][other] = queued[other] || (wait_end[other] && (other < place));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {MaintPlaces{PlaceIdle}};
      place_cmd_q <= '0;
      pending_q <= '0;
      before_q <= '0;
      done_q <= '0;
    end else begin
      state_q <= state_d;
      pending_q <= pending_d;
      before_q <= before_d;
      done_q <= done_d;
      for (int place = 0; place < int'(MaintPlaces); place++) begin
        if (cmd_take && cmd_place[place]) begin
          place_cmd_q[place] <= '{
              op: cmd_i.op,
              scope: cmd_i.scope,
              table_id: cmd_i.table_id,
              tenant: cmd_i.tenant
          };
        end
      end
    end
  end

  assign done_o = done_q;

  // Track the writes of a flush only where rows are written back
  if (Training) begin : g_snapshot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snapshot_q <= '0;
      end else begin
        snapshot_q <= snapshot_d;
      end
    end
  end else begin : g_no_snapshot
    logic unused_snapshot;

    assign snapshot_q      = '0;
    assign unused_snapshot = ^snapshot_d;
  end

  // Mark inputs used only by some builds or by the checks
  logic unused_inputs;
  assign unused_inputs = ^{slot_i.req_valid, slot_i.issue, write_done_i.error,
                           Training ? 1'b0 : ^{trk_busy_i, write_done_i}};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `BZT_ASSERT(CmdPlaceFree, cmd_i.valid |-> ((cmd_place & busy_o) == '0))
  `BZT_ASSERT(CmdPlaceExists, cmd_i.valid |-> ((cmd_place & ~place_valid) == '0))
  `BZT_ASSERT(CmdOpLegal,
              cmd_i.valid |-> (cmd_i.op == MAINT_FLUSH) || (cmd_i.op == MAINT_INVALIDATE))
  `BZT_ASSERT(StepOnlyWhenAsked, step_taken |-> slot_req_o)
  `BZT_ASSERT(AckOnlyForStep, step_ack_i.valid |-> step_busy_q)
  `BZT_ASSERT_ONEHOT0(OneWalk, walking)
  `BZT_ASSERT(WalkMatchesPlace, walk_active_q |-> walking[walk_place_q])
  `BZT_ASSERT(StepStable, slot_req_o && $past(slot_req_o) |-> $stable(step_o))
  `BZT_ASSERT(QueueProgress, (queued != '0) && !walk_active_q |-> (first != '0))
  `BZT_ASSERT_KNOWN(BusyKnown, busy_o)
  `BZT_ASSERT_KNOWN(SlotReqKnown, slot_req_o)

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_count_checks
    for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
      `BZT_ASSERT(NoUnderflow,
                  32'(count_q[tenant][epoch]) + 32'(accept_i[tenant] && (epoch_q[tenant] == epoch)) >=
                  32'(dec[tenant][epoch]))
      `BZT_ASSERT(NoOverflow, count_q[tenant][epoch] != '1)
    end
    `BZT_ASSERT(OneOldEpoch, cmd_i.valid && cmd_scope[tenant] |-> !old_busy[tenant])
  end

endmodule
