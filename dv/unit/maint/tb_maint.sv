// Maintenance unit test

module tb_maint;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned NumSets = 16;
  localparam int unsigned NumTrackers = 16;
  localparam int unsigned NumEffects = 4;
  localparam int unsigned InferSets = 8;
  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned RandomCycles = 120_000;
  localparam int unsigned BusyLag = 4;
  localparam int unsigned OrderSlack = 3;
  localparam int unsigned DoneBound = 60;
  localparam int NoPlace = -1;
  localparam int unsigned MaxInFlight = ReqQueueDepth + MaxRespRows;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  maint_cmd_t                        cmd;
  logic            [MaintPlaces-1:0] busy;
  logic                              walk;
  logic            [MaintPlaces-1:0] done;
  logic            [ NumTenants-1:0] epoch;
  logic            [ NumTenants-1:0] accept;
  effect_t         [ NumEffects-1:0] effect;
  logic                              slot_req;
  slot_t                             slot;
  maint_step_t                       step;
  maint_step_ack_t                   step_ack;
  logic            [NumTrackers-1:0] trk_busy;
  write_done_t                       write_done;

  bzt_maint #(
      .NumTenants (NumTenants),
      .NumSets    (NumSets),
      .NumTrackers(NumTrackers),
      .NumEffects (NumEffects),
      .Training   (1'b1)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cmd_i       (cmd),
      .busy_o      (busy),
      .walk_o      (walk),
      .done_o      (done),
      .epoch_o     (epoch),
      .accept_i    (accept),
      .effect_i    (effect),
      .slot_req_o  (slot_req),
      .slot_i      (slot),
      .step_o      (step),
      .step_ack_i  (step_ack),
      .trk_busy_i  (trk_busy),
      .write_done_i(write_done)
  );

  // Inference build: no writes, so a command ends with its walk
  maint_cmd_t                        inf_cmd;
  logic            [MaintPlaces-1:0] inf_busy;
  logic                              inf_walk;
  logic            [MaintPlaces-1:0] inf_done;
  logic            [ NumTenants-1:0] inf_epoch;
  logic                              inf_slot_req;
  slot_t                             inf_slot;
  maint_step_t                       inf_step;
  maint_step_ack_t                   inf_step_ack;

  bzt_maint #(
      .NumTenants (NumTenants),
      .NumSets    (InferSets),
      .NumTrackers(NumTrackers),
      .NumEffects (NumEffects),
      .Training   (1'b0)
  ) dut_infer (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cmd_i       (inf_cmd),
      .busy_o      (inf_busy),
      .walk_o      (inf_walk),
      .done_o      (inf_done),
      .epoch_o     (inf_epoch),
      .accept_i    ('0),
      .effect_i    ('0),
      .slot_req_o  (inf_slot_req),
      .slot_i      (inf_slot),
      .step_o      (inf_step),
      .step_ack_i  (inf_step_ack),
      .trk_busy_i  ('1),
      .write_done_i('0)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    int tenant;
    bit epoch;
    int ready;
  } request_t;

  typedef struct {
    bit                   active;
    maint_cmd_t           cmd;
    int                   issued;
    bit [NumTenants-1:0]  scope;
    bit [NumTenants-1:0]  waiting;
    bit [NumTenants-1:0]  old_epoch;
    int                   wait_end;
    int                   next_set;
    bit                   walked;
    int                   walk_end;
    bit [NumTrackers-1:0] pend;
    int                   pend_done;
  } place_t;

  int       cycle = 0;
  int       errors = 0;
  int       checks = 0;
  request_t requests                      [          $];
  bit       model_epoch                   [ NumTenants];
  bit       stalled                       [ NumTenants];
  place_t   places                        [MaintPlaces];
  int       walk_place = NoPlace;
  int       last_walk_end_place = NoPlace;
  int       not_busy_run                  [MaintPlaces];
  int       empty_since                   [ NumTenants] [2];

  // Tracker traffic
  bit       trk_state                     [NumTrackers];
  int       trk_done_at                   [NumTrackers];
  bit       trk_alloc_next                [NumTrackers];

  // Slot traffic
  int       last_slot = -100;
  int       step_slot = -1;
  int       step_place = NoPlace;
  int       capture_place = NoPlace;
  bit       step_revisit;

  // Knobs
  int       accept_percent = 20;
  int       effect_low = 3;
  int       effect_high = 60;
  int       slot_percent = 60;
  int       revisit_percent = 10;
  int       trk_alloc_percent = 6;
  int       trk_low = 5;
  int       trk_high = 300;
  int       cmd_percent = 2;
  bit       keep_accepting                [ NumTenants];

  // Statistics
  int       n_accepts = 0;
  int       n_effects = 0;
  int       n_cmds = 0;
  int       n_done = 0;
  int       n_refused = 0;
  int       n_revisits = 0;
  int       n_steps = 0;
  int       n_waited_writes = 0;
  int       n_order_checks = 0;
  int       n_new_epoch_at_done = 0;
  int       n_arrival_checks = 0;

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int place_of(maint_cmd_t command);
    return (command.scope == SCOPE_ALL) ? int'(MaintPlaceAll) : int'(command.tenant);
  endfunction

  function automatic bit [NumTenants-1:0] scope_of(maint_cmd_t command);
    bit [NumTenants-1:0] scope = '0;
    if (command.scope == SCOPE_ALL) scope = '1;
    else scope[command.tenant] = 1'b1;
    return scope;
  endfunction

  function automatic int outstanding(int tenant, bit which_epoch);
    int count = 0;
    foreach (requests[index]) begin
      if (requests[index].tenant == tenant && requests[index].epoch == which_epoch) count++;
    end
    return count;
  endfunction

  // A place refuses while its command runs or while a tenant of its scope
  // still has requests in its old epoch
  function automatic bit model_busy(int place);
    bit old_left = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if ((place == int'(MaintPlaceAll) || place == tenant) && outstanding(
              tenant, !model_epoch[tenant]
          ) != 0) begin
        old_left = 1'b1;
      end
    end
    return places[place].active || old_left;
  endfunction

  function automatic bit place_exists(int place);
    return place < NumTenants || place == int'(MaintPlaceAll);
  endfunction

  task automatic fail(string message);
    $error("tb_maint: cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------

  task automatic clear_inputs();
    cmd = '0;
    accept = '0;
    effect = '0;
    slot = '0;
    step_ack = '0;
    write_done = '0;
  endtask

  task automatic reset_model();
    requests.delete();
    walk_place = NoPlace;
    last_walk_end_place = NoPlace;
    step_slot = -1;
    step_place = NoPlace;
    last_slot = -100;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      model_epoch[tenant] = 1'b0;
    end
    for (int place = 0; place < MaintPlaces; place++) begin
      places[place] = '{default: 0};
      places[place].wait_end = -1;
      not_busy_run[place] = 0;
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      trk_state[trk] = 1'b0;
      trk_alloc_next[trk] = 1'b0;
    end
    trk_busy = '0;
  endtask

  // Accept requests with the epoch shown this cycle
  task automatic drive_accepts();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if ((chance(
              accept_percent
          ) || (keep_accepting[tenant] && chance(
              70
          ))) && outstanding(
              tenant, 1'b0
          ) + outstanding(
              tenant, 1'b1
          ) < int'(MaxInFlight)) begin
        accept[tenant] = 1'b1;
        requests.push_back('{tenant: tenant, epoch: model_epoch[tenant],
                           ready: cycle + $urandom_range(effect_high, effect_low)});
        n_accepts++;
      end
    end
  endtask

  // Let requests take effect, several per event where they share an epoch
  task automatic drive_effects();
    int first;
    int count;
    int limit;
    int index;
    int tenant;
    bit which;
    for (int source = 0; source < NumEffects; source++) begin
      first = -1;
      count = 0;
      foreach (requests[position]) begin
        if (first < 0 && requests[position].ready <= cycle &&
            !stalled[requests[position].tenant]) begin
          first = position;
        end
      end
      if (first < 0 || !chance(70)) continue;
      tenant = requests[first].tenant;
      which  = requests[first].epoch;
      limit  = $urandom_range(4, 1);
      index  = 0;
      while (index < requests.size() && count < limit) begin
        if (requests[index].tenant == tenant && requests[index].epoch == which &&
            requests[index].ready <= cycle) begin
          requests.delete(index);
          count++;
        end else begin
          index++;
        end
      end
      effect[source].valid  = 1'b1;
      effect[source].tenant = tenant_t'(tenant);
      effect[source].epoch  = which;
      effect[source].count  = (RidW + 1)'(count);
      n_effects += count;
    end
  endtask

  // Allocate and complete writes. A completion clears the busy bit in the
  // cycle of its event.
  task automatic drive_trackers();
    int done_trk = -1;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (trk_state[trk] && trk_done_at[trk] <= cycle && done_trk < 0) done_trk = trk;
    end
    if (done_trk >= 0) begin
      write_done = '{valid: 1'b1, trk_id: trk_id_t'(done_trk), error: chance(10)};
      trk_state[done_trk] = 1'b0;
      for (int place = 0; place < MaintPlaces; place++) places[place].pend[done_trk] = 1'b0;
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (trk_alloc_next[trk] && !trk_state[trk]) begin
        trk_state[trk]   = 1'b1;
        trk_done_at[trk] = cycle + $urandom_range(trk_high, trk_low);
      end
      trk_alloc_next[trk] = 1'b0;
    end
    if (chance(trk_alloc_percent)) begin
      int trk = $urandom_range(NumTrackers - 1);
      if (!trk_state[trk] && trk != done_trk) trk_alloc_next[trk] = 1'b1;
    end
    for (int trk = 0; trk < NumTrackers; trk++) trk_busy[trk] = trk_state[trk];
  endtask

  // Ingress and tagpipe: give slots to steps and acknowledge them at S+3
  task automatic drive_slots();
    if (step_slot >= 0 && cycle == step_slot + 3) begin
      step_ack.valid   = 1'b1;
      step_ack.revisit = step_revisit;
      if (step_revisit) n_revisits++;
      step_observed_ack();
      step_slot = -1;
    end
    if (slot_req && step_slot < 0 && cycle >= last_slot + int'(SlotCycles) && chance(
            slot_percent
        )) begin
      slot.valid = 1'b1;
      slot.maint_valid = 1'b1;
      last_slot = cycle;
      step_slot = cycle;
      step_revisit = chance(revisit_percent);
      step_observed();
    end else if (cycle >= last_slot + int'(SlotCycles) && chance(20)) begin
      // Request slots in between
      slot.valid = 1'b1;
      slot.req_valid = 1'b1;
      last_slot = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Walk checks
  // ---------------------------------------------------------------------------

  // Pick the place that must walk next: the earliest wait end, within slack
  task automatic step_observed();
    int place = (step.scope == SCOPE_ALL) ? int'(MaintPlaceAll) : int'(step.tenant);
    n_steps++;
    if (!place_exists(place) || !places[place].active) begin
      fail($sformatf("step for place %0d without a command", place));
      return;
    end
    if (walk_place == NoPlace) begin
      check(places[place].wait_end >= 0 && places[place].wait_end <= cycle, $sformatf(
            "place %0d walks before its wait ended", place));
      check(!places[place].walked, $sformatf("place %0d walks twice", place));
      for (int other = 0; other < MaintPlaces; other++) begin
        if (other != place && places[other].active && !places[other].walked &&
            places[other].wait_end >= 0 &&
            places[other].wait_end + int'(OrderSlack) < places[place].wait_end) begin
          fail($sformatf("place %0d walks before place %0d, whose wait ended first", place, other));
        end
        if (other != place && places[other].active && !places[other].walked &&
            places[other].wait_end >= 0) begin
          n_order_checks++;
        end
      end
      walk_place = place;
    end
    check(place == walk_place, $sformatf(
          "step of place %0d during the walk of place %0d", place, walk_place));
    check(walk, "walk_o low during a step");
    check(
        step.op == places[place].cmd.op && step.scope == places[place].cmd.scope &&
          step.tenant == places[place].cmd.tenant &&
          (step.scope != SCOPE_TABLE || step.table_id == places[place].cmd.table_id),
        $sformatf("step fields differ from the command of place %0d", place));
    check(int'(step.set) == places[place].next_set, $sformatf(
          "step set %0d, expected %0d", step.set, places[place].next_set));
    step_place = place;
  endtask

  task automatic step_observed_ack();
    int place = step_place;
    if (place == NoPlace || step_revisit) return;
    places[place].next_set++;
    if (places[place].next_set == int'(NumSets)) begin
      places[place].walked = 1'b1;
      places[place].walk_end = cycle;
      walk_place = NoPlace;
      capture_place = place;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Commands as csr gives them
  // ---------------------------------------------------------------------------

  task automatic issue(maint_cmd_t command);
    int place = place_of(command);
    if (model_busy(place) || busy[place]) begin
      if (model_busy(place)) n_refused++;
      check(busy[place], $sformatf("place %0d free while the model holds it", place));
      return;
    end
    cmd = command;
    cmd.valid = 1'b1;
    places[place] = '{default: 0};
    places[place].active = 1'b1;
    places[place].cmd = command;
    places[place].issued = cycle;
    places[place].scope = scope_of(command);
    places[place].waiting = scope_of(command);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      places[place].old_epoch[tenant] = model_epoch[tenant];
    end
    places[place].wait_end = -1;
    n_cmds++;
  endtask

  function automatic maint_cmd_t random_cmd(int place);
    maint_cmd_t command = '0;
    command.op = chance(50) ? MAINT_FLUSH : MAINT_INVALIDATE;
    if (place == int'(MaintPlaceAll)) begin
      command.scope = SCOPE_ALL;
    end else begin
      command.scope  = chance(50) ? SCOPE_TABLE : SCOPE_TENANT;
      command.tenant = tenant_t'(place);
      if (command.scope == SCOPE_TABLE) command.table_id = table_t'($urandom_range(63));
    end
    return command;
  endfunction

  function automatic int random_place();
    int pick = $urandom_range(NumTenants);
    return (pick == NumTenants) ? int'(MaintPlaceAll) : pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle checks of the outputs
  // ---------------------------------------------------------------------------

  // The old epochs of the place's tenants have been empty for a while, so
  // the counts have caught up with the last effects
  function automatic bit settled(int place);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if ((place == int'(MaintPlaceAll) || place == tenant) &&
          cycle < empty_since[tenant][!model_epoch[tenant]] + int'(BusyLag)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic track_empty();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int which = 0; which < 2; which++) begin
        if (outstanding(tenant, which[0]) != 0) empty_since[tenant][which] = cycle + 1;
      end
    end
  endtask

  task automatic check_outputs();
    track_empty();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      check(epoch[tenant] == model_epoch[tenant], $sformatf(
            "tenant %0d epoch %0b, expected %0b", tenant, epoch[tenant], model_epoch[tenant]));
    end

    for (int place = 0; place < MaintPlaces; place++) begin
      if (!place_exists(place)) begin
        check(!busy[place] && !done[place], $sformatf("absent place %0d active", place));
        continue;
      end

      // Completion
      if (places[place].active && places[place].walked && places[place].pend == '0 &&
          places[place].pend_done == 0) begin
        places[place].pend_done = cycle;
      end
      if (done[place]) begin
        if (!places[place].active || !places[place].walked) begin
          fail($sformatf("done for place %0d before its walk ended", place));
          continue;
        end
        check(places[place].pend == '0, $sformatf(
              "done for place %0d with writes still pending", place));
        for (int tenant = 0; tenant < NumTenants; tenant++) begin
          if (places[place].scope[tenant] && outstanding(tenant, model_epoch[tenant]) != 0)
            n_new_epoch_at_done++;
        end
        places[place].active = 1'b0;
        n_done++;
      end else if (places[place].active && places[place].walked &&
                   places[place].pend_done > 0 &&
                   cycle > places[place].pend_done + int'(DoneBound)) begin
        fail($sformatf("place %0d not done %0d cycles after its writes completed", place, DoneBound
             ));
        places[place].active = 1'b0;
      end

      // Busy within two cycles of the command, and while old requests remain
      if (model_busy(place) && !(places[place].active && cycle < places[place].issued + 2)) begin
        check(busy[place], $sformatf("place %0d not busy", place));
      end
      if (!model_busy(place) && settled(place)) not_busy_run[place]++;
      else not_busy_run[place] = 0;
      if (not_busy_run[place] > int'(BusyLag)) begin
        check(!busy[place], $sformatf("place %0d busy with nothing left", place));
      end

      // Record the end of the wait. A tenant stops being waited for once its
      // requests of the old epoch have drained.
      if (places[place].active && places[place].wait_end < 0 && cycle > places[place].issued) begin
        for (int tenant = 0; tenant < NumTenants; tenant++) begin
          if (places[place].waiting[tenant] && outstanding(
                  tenant, places[place].old_epoch[tenant]
              ) == 0) begin
            places[place].waiting[tenant] = 1'b0;
          end
        end
        if (places[place].waiting == '0) places[place].wait_end = cycle;
      end
    end
  endtask

  // Csr decides the refusal of a command written back to back with this one
  // in the cycle this one arrives. Every other place that shares a tenant with
  // requests in flight must already be busy then, because the flip makes them
  // the old epoch.
  task automatic check_arrival();
    bit [NumTenants-1:0] scope = scope_of(cmd);
    int own = place_of(cmd);
    #1;
    for (int place = 0; place < MaintPlaces; place++) begin
      bit loaded = 1'b0;
      if (place == own || !place_exists(place)) continue;
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (scope[tenant] && (place == int'(MaintPlaceAll) || place == tenant) && outstanding(
                tenant, model_epoch[tenant]
            ) != 0) begin
          loaded = 1'b1;
        end
      end
      if (loaded) begin
        n_arrival_checks++;
        check(busy[place], $sformatf(
              "place %0d not busy in the cycle a command of place %0d arrives", place, own));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clocking
  // ---------------------------------------------------------------------------

  bit flip_next[NumTenants];

  // Writes busy in the cycle after the last step's decision, including
  // those allocated at that decision
  task automatic capture_pending();
    int place = capture_place;
    if (place == NoPlace) return;
    capture_place = NoPlace;
    if (chance(50)) begin
      int trk = $urandom_range(NumTrackers - 1);
      if (!trk_state[trk]) trk_alloc_next[trk] = 1'b1;
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      places[place].pend[trk] = trk_state[trk] || trk_alloc_next[trk];
    end
    if (places[place].pend != '0) n_waited_writes++;
  endtask

  task automatic cycle_body(bit do_commands, bit forced, maint_cmd_t command);
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > int'(MaxCycles)) begin
      $fatal(1, "tb_maint: watchdog at cycle %0d", cycle);
    end

    // Apply the epoch flips of last cycle's command
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (flip_next[tenant]) model_epoch[tenant] = !model_epoch[tenant];
      flip_next[tenant] = 1'b0;
    end

    clear_inputs();
    check_outputs();
    drive_slots();
    drive_trackers();
    capture_pending();
    drive_accepts();
    drive_effects();
    if (forced) begin
      issue(command);
    end else if (do_commands && chance(cmd_percent)) begin
      issue(random_cmd(random_place()));
    end
    if (cmd.valid) begin
      bit [NumTenants-1:0] scope = scope_of(cmd);
      for (int tenant = 0; tenant < NumTenants; tenant++) flip_next[tenant] = scope[tenant];
      check_arrival();
    end
  endtask

  task automatic step_cycle(bit do_commands);
    cycle_body(do_commands, 1'b0, '0);
  endtask

  task automatic run(int cycles, bit do_commands);
    repeat (cycles) step_cycle(do_commands);
  endtask

  task automatic wait_idle(int limit);
    int start = cycle;
    bit any;
    do begin
      step_cycle(1'b0);
      any = 1'b0;
      for (int place = 0; place < MaintPlaces; place++) any |= places[place].active;
    end while (any && cycle < start + limit);
    if (any) fail("commands did not complete");
  endtask

  task automatic issue_now(maint_cmd_t command);
    cycle_body(1'b0, 1'b1, command);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // A stalled tenant blocks only commands of its own scope
  task automatic case_stalled_tenant();
    maint_cmd_t command;
    int done_before;
    $display("tb_maint: stalled tenant 0 while tenant 1 flushes");
    stalled[0] = 1'b1;
    run(100, 1'b0);
    check(outstanding(0, model_epoch[0]) > 0, "tenant 0 has no outstanding requests");
    command = '{
        valid: 1'b0,
        op: MAINT_FLUSH,
        scope: SCOPE_TABLE,
        table_id: 6'd9,
        tenant: tenant_t'(1)
    };
    issue_now(command);
    command = '{
        valid: 1'b0,
        op: MAINT_INVALIDATE,
        scope: SCOPE_TENANT,
        table_id: 6'd0,
        tenant: tenant_t'(0)
    };
    issue_now(command);
    done_before = n_done;
    begin
      int start = cycle;
      while (places[1].active && cycle < start + 20000) step_cycle(1'b0);
    end
    check(!places[1].active, "tenant 1 flush blocked by stalled tenant 0");
    check(places[0].active && places[0].wait_end < 0, "tenant 0 command ended its wait");
    // Further commands in the stalled scope are refused
    issue_now(random_cmd(0));
    issue_now(random_cmd(int'(MaintPlaceAll)));
    check(busy[0] && busy[MaintPlaceAll], "stalled scope not busy");
    stalled[0] = 1'b0;
    wait_idle(20000);
  endtask

  // A place whose scope shares a tenant with a waiting command is refused
  // until that tenant's old epoch has drained, from the cycle the waiting
  // command arrives
  task automatic overlap_refused(int waiting_place, int stalled_tenant, int other_place);
    maint_cmd_t command;
    int start;
    int drained;
    int arrivals = n_arrival_checks;
    stalled[stalled_tenant] = 1'b1;
    run(100, 1'b0);
    check(outstanding(stalled_tenant, model_epoch[stalled_tenant]) > 0, $sformatf(
          "tenant %0d has no outstanding requests", stalled_tenant));

    // Take the waiting place, then try the other place back to back
    command = random_cmd(waiting_place);
    command.op = MAINT_FLUSH;
    issue_now(command);
    check(places[waiting_place].active, $sformatf("place %0d refused", waiting_place));
    check(n_arrival_checks > arrivals, "no arrival check was made");
    check(busy[other_place], $sformatf(
          "place %0d not busy in the cycle the command of place %0d arrives",
          other_place,
          waiting_place
          ));

    // Refused while the stalled tenant holds requests of its old epoch
    repeat (200) begin
      issue_now(random_cmd(other_place));
      check(
          !places[other_place].active, $sformatf(
          "place %0d accepted while tenant %0d still has old requests", other_place, stalled_tenant
          ));
      check(places[waiting_place].wait_end < 0, $sformatf(
            "place %0d ended its wait with tenant %0d stalled", waiting_place, stalled_tenant));
    end

    // Accepted soon after the stalled tenant's old epoch has drained
    stalled[stalled_tenant] = 1'b0;
    start = cycle;
    drained = -1;
    while (!places[other_place].active && cycle < start + 5000) begin
      if (drained < 0 && outstanding(stalled_tenant, !model_epoch[stalled_tenant]) == 0) begin
        drained = cycle;
      end
      issue_now(random_cmd(other_place));
    end
    check(places[other_place].active, $sformatf(
          "place %0d never accepted after the drain", other_place));
    check(drained >= 0 && places[other_place].issued <= drained + int'(BusyLag) + 2, $sformatf(
          "place %0d accepted at cycle %0d, old epoch drained at %0d",
          other_place,
          places[other_place].issued,
          drained
          ));
    wait_idle(40000);
  endtask

  task automatic case_refuse_overlapping_epoch();
    $display("tb_maint: flush of all behind a waiting flush of stalled tenant 0");
    overlap_refused(0, 0, int'(MaintPlaceAll));
    $display("tb_maint: flush of tenant 1 behind a waiting flush of all, tenant 1 stalled");
    overlap_refused(int'(MaintPlaceAll), 1, 1);
  endtask

  // A table flush under a steady stream of accepts to its tenant
  task automatic case_flush_under_traffic();
    maint_cmd_t command;
    int new_epoch_count = n_new_epoch_at_done;
    $display("tb_maint: table flush while tenant 2 keeps accepting");
    keep_accepting[2] = 1'b1;
    run(200, 1'b0);
    command = '{
        valid: 1'b0,
        op: MAINT_FLUSH,
        scope: SCOPE_TABLE,
        table_id: 6'd17,
        tenant: tenant_t'(2)
    };
    issue_now(command);
    begin
      int start = cycle;
      while (places[2].active && cycle < start + 5000) step_cycle(1'b0);
      check(!places[2].active, "flush under traffic did not complete");
    end
    check(n_new_epoch_at_done > new_epoch_count, "no new requests were outstanding at completion");
    keep_accepting[2] = 1'b0;
    wait_idle(20000);
  endtask

  // Two queued commands walk in the order their waits ended
  task automatic case_walk_order();
    maint_cmd_t command;
    $display("tb_maint: walk order of queued commands");
    slot_percent = 10;
    command = '{
        valid: 1'b0,
        op: MAINT_FLUSH,
        scope: SCOPE_TENANT,
        table_id: 6'd0,
        tenant: tenant_t'(3)
    };
    issue_now(command);
    run(20, 1'b0);
    stalled[1] = 1'b1;
    run(30, 1'b0);
    command.tenant = tenant_t'(1);
    issue_now(command);
    command.tenant = tenant_t'(2);
    issue_now(command);
    run(40, 1'b0);
    stalled[1] = 1'b0;
    wait_idle(40000);
    slot_percent = 60;
  endtask

  // Completion waits for slow writes pending at the end of the walk
  task automatic case_slow_writes();
    maint_cmd_t command;
    int waited = n_waited_writes;
    $display("tb_maint: completion behind slow writes");
    trk_low = 400;
    trk_high = 1500;
    trk_alloc_percent = 20;
    run(100, 1'b0);
    command = '{
        valid: 1'b0,
        op: MAINT_INVALIDATE,
        scope: SCOPE_ALL,
        table_id: 6'd0,
        tenant: tenant_t'(0)
    };
    issue_now(command);
    trk_alloc_percent = 0;
    wait_idle(40000);
    check(n_waited_writes > waited, "no writes were pending at the end of the walk");
    trk_low = 5;
    trk_high = 300;
    trk_alloc_percent = 6;
  endtask

  // Inference build: the walk alone completes a command
  task automatic case_inference();
    int steps = 0;
    int set = 0;
    int slot_at = -1;
    int start = cycle;
    bit got_done = 1'b0;
    $display("tb_maint: inference build");
    @(posedge clk);
    #1;
    clear_inputs();
    cycle++;
    inf_cmd = '{
        valid: 1'b1,
        op: MAINT_FLUSH,
        scope: SCOPE_TABLE,
        table_id: 6'd3,
        tenant: tenant_t'(1)
    };
    @(posedge clk);
    #1;
    cycle++;
    inf_cmd = '0;
    while (!got_done && cycle < start + 2000) begin
      @(posedge clk);
      #1;
      cycle++;
      inf_slot = '0;
      inf_step_ack = '0;
      check(inf_busy[1] || inf_done[1], "inference place not busy");
      if (inf_done[1]) begin
        check(set == int'(InferSets), "inference done before the walk ended");
        got_done = 1'b1;
      end
      if (slot_at >= 0 && cycle == slot_at + 3) begin
        inf_step_ack = '{valid: 1'b1, revisit: 1'b0};
        set++;
        slot_at = -1;
      end else if (inf_slot_req && slot_at < 0) begin
        check(int'(inf_step.set) == set, "inference walk out of order");
        inf_slot = '0;
        inf_slot.valid = 1'b1;
        inf_slot.maint_valid = 1'b1;
        slot_at = cycle;
      end
    end
    check(got_done, "inference command did not complete");
    @(posedge clk);
    #1;
    check(!inf_busy[1], "inference place still busy");
  endtask

  // Reset in mid-traffic, then a command in the first cycle after it
  task automatic case_reset();
    maint_cmd_t command;
    $display("tb_maint: reset under traffic");
    run(300, 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    reset_model();
    for (int tenant = 0; tenant < NumTenants; tenant++) flip_next[tenant] = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(busy == '0 && !walk && !slot_req && done == '0 && epoch == '0, "outputs active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    command = '{
        valid: 1'b0,
        op: MAINT_FLUSH,
        scope: SCOPE_ALL,
        table_id: 6'd0,
        tenant: tenant_t'(0)
    };
    issue_now(command);
    check(cmd.valid, "command refused in the first cycle after reset");
    wait_idle(20000);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    clear_inputs();
    inf_cmd = '0;
    inf_slot = '0;
    inf_step_ack = '0;
    reset_model();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      stalled[tenant] = 1'b0;
      keep_accepting[tenant] = 1'b0;
      flip_next[tenant] = 1'b0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset
    begin
      maint_cmd_t command;
      command = '{
          valid: 1'b0,
          op: MAINT_FLUSH,
          scope: SCOPE_TENANT,
          table_id: 6'd0,
          tenant: tenant_t'(0)
      };
      issue_now(command);
      check(cmd.valid, "command refused in the first cycle after reset");
    end
    wait_idle(20000);

    case_stalled_tenant();
    case_refuse_overlapping_epoch();
    case_flush_under_traffic();
    case_walk_order();
    case_slow_writes();
    case_inference();

    $display("tb_maint: random phase, %0d cycles", RandomCycles);
    for (int chunk = 0; chunk < 10; chunk++) begin
      if (chunk == 4) stalled[$urandom_range(NumTenants-1)] = 1'b1;
      if (chunk == 6) begin
        for (int tenant = 0; tenant < NumTenants; tenant++) stalled[tenant] = 1'b0;
      end
      cmd_percent = (chunk % 2 == 0) ? 2 : 8;
      run(RandomCycles / 10, 1'b1);
      $display("tb_maint: cycle %0d, %0d commands, %0d done, %0d refused, %0d steps, %0d checks",
               cycle, n_cmds, n_done, n_refused, n_steps, checks);
    end
    for (int tenant = 0; tenant < NumTenants; tenant++) stalled[tenant] = 1'b0;
    wait_idle(40000);

    case_reset();

    $display("tb_maint: %0d accepts, %0d effects, %0d commands, %0d done, %0d refused", n_accepts,
             n_effects, n_cmds, n_done, n_refused);
    $display("tb_maint: %0d steps, %0d revisits, %0d walks behind writes, %0d order checks",
             n_steps, n_revisits, n_waited_writes, n_order_checks);
    $display("tb_maint: %0d arrival checks, %0d checks, %0d errors", n_arrival_checks, checks,
             errors);
    if (errors != 0) $fatal(1, "tb_maint: %0d errors", errors);
    if (n_done < 40 || n_refused < 10 || n_revisits < 20 || n_waited_writes < 10 ||
        n_order_checks < 5) begin
      $fatal(1, "tb_maint: too little traffic");
    end
    $display("tb_maint: PASS");
    $finish;
  end

endmodule
