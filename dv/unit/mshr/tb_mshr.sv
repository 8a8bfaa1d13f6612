// MSHR unit test

module tb_mshr #(
    parameter bit Training = 1'b1,
    parameter string Name = "tb_mshr"
);
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned NumMshrs = 16;
  localparam int unsigned NumRespRows = 32;
  localparam int unsigned NumKeys = 6;
  localparam int unsigned NumTrk = 6;
  localparam int unsigned PhaseSlots = 3000;
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned StallCycles = 3000;
  localparam int unsigned FreeSlack = 24;

  typedef enum int {
    FILL_OK,
    FILL_R_ERROR,
    FILL_B_ERROR,
    FILL_FWD_POISON
  } fill_kind_e;

  typedef enum int {
    ENT_FREE,
    ENT_OPEN,
    ENT_TAKEN,
    ENT_ACKED
  } ent_state_e;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  tenant_cfg_t   [NumTenants-1:0] tenant_cfg;
  mshr_reserve_t                  reserve;
  logic          [NumTenants-1:0] can_take;
  slot_t                          slot;
  mshr_match_t                    match;
  mshr_id_t                       free_id;
  mshr_cmd_t                      cmd;
  retire_t                        retire;
  logic                           retire_pending;
  retire_ack_t                    retire_ack;
  logic          [NumTenants-1:0] wb_free;
  effect_t       [           1:0] effect;
  admit_t                         admit;
  fill_req_t                      fill_req;
  logic                           fill_ready;
  fill_beat_t                     fill_beat;
  fwd_beat_t                      fwd_beat;
  write_done_t                    write_done;
  rsp_beat_t                      rsp_beat;
  logic                           rsp_beat_ready;
  pay_rd_t                        pay_rd;
  logic                           pay_rd_ready;
  data_t                          pay_data;
  acc_in_t                        acc_in;
  logic                           acc_ready;
  acc_out_t                       acc_out;
  rsp_done_t                      done;
  err_evt_t                       err;
  logic          [  NumMshrs-1:0] fill_final;
  fill_rd_t                       fill_rd;
  data_t                          fill_data;
  wb_copy_t                       wb_copy;

  bzt_mshr #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .Training   (Training)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tenant_cfg_i    (tenant_cfg),
      .reserve_i       (reserve),
      .can_take_o      (can_take),
      .slot_i          (slot),
      .match_o         (match),
      .free_id_o       (free_id),
      .cmd_i           (cmd),
      .retire_o        (retire),
      .retire_pending_o(retire_pending),
      .retire_ack_i    (retire_ack),
      .wb_free_i       (wb_free),
      .effect_o        (effect),
      .admit_i         (admit),
      .fill_req_o      (fill_req),
      .fill_ready_i    (fill_ready),
      .fill_beat_i     (fill_beat),
      .fwd_beat_i      (fwd_beat),
      .write_done_i    (write_done),
      .rsp_beat_o      (rsp_beat),
      .rsp_beat_ready_i(rsp_beat_ready),
      .pay_rd_o        (pay_rd),
      .pay_rd_ready_i  (pay_rd_ready),
      .pay_data_i      (pay_data),
      .acc_o           (acc_in),
      .acc_ready_i     (acc_ready),
      .acc_i           (acc_out),
      .done_o          (done),
      .err_o           (err),
      .fill_final_o    (fill_final),
      .fill_rd_i       (fill_rd),
      .fill_data_o     (fill_data),
      .wb_copy_o       (wb_copy)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  int                          cycle = 0;
  int                          errors = 0;
  int                          checks = 0;

  // Entries
  ent_state_e                  e_state                  [   NumMshrs];
  key_t                        e_key                    [   NumMshrs];
  tenant_t                     e_tenant                 [   NumMshrs];
  format_e                     e_format                 [   NumMshrs];
  addr_t                       e_addr                   [   NumMshrs];
  set_t                        e_set                    [   NumMshrs];
  way_t                        e_way                    [   NumMshrs];
  bit                          e_has_way                [   NumMshrs];
  bit                          e_victim_valid           [   NumMshrs];
  key_t                        e_victim_key             [   NumMshrs];
  bit                          e_from_wb                [   NumMshrs];
  bit                          e_wait_write             [   NumMshrs];
  int                          e_trk                    [   NumMshrs];
  fill_kind_e                  e_kind                   [   NumMshrs];
  int                          e_err_beat               [   NumMshrs];
  data_t                       e_fill                   [   NumMshrs]                 [BeatsPerRow];
  data_t                       e_cur                    [   NumMshrs]                 [BeatsPerRow];
  bit                          e_changed                [   NumMshrs];
  int                          e_alloc_cyc              [   NumMshrs];
  int                          e_fill_done_cyc          [   NumMshrs];
  bit                          e_ar_seen                [   NumMshrs];
  int                          e_beats_sent             [   NumMshrs];
  int                          e_next_beat_at           [   NumMshrs];
  int                          e_admit_at               [   NumMshrs];
  int                          e_admit_cyc              [   NumMshrs];
  bit                          e_admit_val              [   NumMshrs];
  int                          e_epoch_count            [   NumMshrs]                 [          2];
  retire_e                     e_outcome                [   NumMshrs];
  wb_id_t                      e_wb_id                  [   NumMshrs];
  bit         [           3:0] e_copy_mask              [   NumMshrs];
  bit                          e_final_seen             [   NumMshrs];
  int                          e_last_cyc               [   NumMshrs];
  int                          e_ack_cyc                [   NumMshrs];
  int                          e_serial                 [   NumMshrs];

  // Occupants by allocation serial, kept until their last waiter completes
  fill_kind_e                  s_kind                   [int];
  int                          s_waiters                [int]                         [          $];
  int                          s_next_done              [int];
  format_e                     s_format                 [int];
  int                          s_id                     [int];
  tenant_t                     s_tenant                 [int];
  key_t                        s_key                    [int];
  bit                          s_updates_merged         [int];
  int                          serial_count = 0;
  int                          err_wait                 [          $];
  int                          unfinished               [          $];

  // Waiters by response row
  bit                          w_busy                   [NumRespRows];
  bit                          w_in_mshr                [NumRespRows];
  int                          w_serial                 [NumRespRows];
  opcode_e                     w_op                     [NumRespRows];
  data_t                       w_payload                [NumRespRows]                 [BeatsPerRow];
  data_t                       w_expect                 [NumRespRows]                 [BeatsPerRow];
  bit         [           3:0] w_beats                  [NumRespRows];
  bit         [           3:0] w_acc_issued             [NumRespRows];
  bit         [           3:0] w_acc_results            [NumRespRows];
  bit                          w_done                   [NumRespRows];
  int                          w_free_at                [NumRespRows];

  // Outstanding writes of the write-back model
  bit                          t_busy                   [     NumTrk];
  int                          t_done_at                [     NumTrk];
  bit                          t_err                    [     NumTrk];
  bit                          t_fired                  [     NumTrk];
  int                          t_fired_cyc              [     NumTrk];

  // Quota model
  int                          q_res                    [ NumTenants];
  int                          q_recent                 [ NumTenants]                 [          $];

  // Effects per tenant and epoch
  int                          eff_expected             [ NumTenants]                 [          2];
  int                          eff_observed             [ NumTenants]                 [          2];

  // Slot in flight
  bit                          sl_active = 1'b0;
  int                          sl_cycle;
  bit                          sl_req;
  tenant_t                     sl_tenant;
  key_t                        sl_key;
  int                          sl_rid;
  opcode_e                     sl_op;
  bit                          sl_epoch;
  bit                          sl_taken;
  int                          sl_retire_id;
  bit                          sl_exp_hit;
  int                          sl_exp_id;
  mshr_id_t                    sl_free_id_before;
  int                          next_slot_min = 0;
  bit                          plan_slot = 1'b0;
  bit                          plan_req;
  bit                          allow_requests = 1'b1;
  bit                          first_after_reset = 1'b0;

  // Directed sequences: forced key, opcodes, fill outcome and timing
  bit                          dir_active = 1'b0;
  opcode_e                     dir_ops                  [          $];
  fill_kind_e                  dir_kind;
  bit                          dir_early_b = 1'b0;
  int                          dir_trk = -1;
  int                          dir_delay = 60;
  bit                          dir_from_wb = 1'b0;
  int                          dir_fwd_delay;
  int                          dir_stall_until = -1;

  // Merge placed against the allocating lookup's last R beat
  bit                          dir_sweep = 1'b0;
  int                          dir_offset;
  int                          dir_last_beat_at;
  int                          dir_last_beat_cyc;
  int                          dir_merge_cyc;

  // Side models
  int                          pay_rd_rid = -1;
  int                          pay_rd_beat;
  int                          fill_rd_entry = -1;
  int                          fill_rd_beat;
  acc_out_t                    acc_pipe                 [          $];
  int                          acc_due                  [          $];
  logic       [NumTenants-1:0] wb_free_prev;
  key_t                        keys                     [    NumKeys];
  bit                          admit_used               [int];

  // Traffic counters
  int                          n_alloc = 0;
  int                          n_merge = 0;
  int                          n_release = 0;
  int                          n_lookup_ok = 0;
  int                          n_update_ok = 0;
  int                          n_poison = 0;
  int                          n_poison_beats = 0;
  int                          n_r_err = 0;
  int                          n_b_err = 0;
  int                          n_b_early = 0;
  int                          n_fwd_poison = 0;
  int                          n_from_wb = 0;
  int                          n_wait_write = 0;
  int                          n_err_merged_update = 0;
  int                          n_straggler = 0;
  int                          n_ret                    [          4] = '{0, 0, 0, 0};
  int                          n_fill_rd = 0;
  int                          n_wb_copy = 0;
  int                          n_refused = 0;
  int                          n_dataarr_acc = 0;
  int                          last_progress = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic data_t rand_data();
    data_t value;
    for (int lane = 0; lane < DataW / 32; lane++) value[lane*32+:32] = $urandom;
    return value;
  endfunction

  // Behavioural accumulator: integer add per 32-bit lane
  function automatic data_t lane_add(data_t row, data_t grad);
    data_t sum;
    for (int lane = 0; lane < DataW / 32; lane++) begin
      sum[lane*32+:32] = row[lane*32+:32] + grad[lane*32+:32];
    end
    return sum;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    $error("%s: cycle %0d: %s", Name, cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "%s: FAIL, too many errors", Name);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  function automatic bit entry_failed(int entry);
    return e_kind[entry] != FILL_OK;
  endfunction

  function automatic bit serial_failed(int serial);
    return s_kind[serial] != FILL_OK;
  endfunction

  // The allocating request of an R fill that fails after the given beat
  function automatic bit lead_before_error(int rid, int beat);
    int serial = w_serial[rid];
    int entry = s_id[serial];
    return s_waiters[serial].size() != 0 && s_waiters[serial][0] == rid &&
           e_kind[entry] == FILL_R_ERROR && beat < e_err_beat[entry];
  endfunction

  function automatic int open_entry_for(key_t key);
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (e_state[entry] == ENT_OPEN && e_key[entry] == key) return entry;
    end
    return -1;
  endfunction

  function automatic int free_rid();
    int start = $urandom_range(NumRespRows - 1);
    for (int step = 0; step < NumRespRows; step++) begin
      int rid = (start + step) % NumRespRows;
      if (!w_busy[rid]) return rid;
    end
    return -1;
  endfunction

  // Entries surely held, or possibly still held when with_recent is set
  function automatic int entries_of(int tenant, bit with_recent);
    int count = 0;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (e_state[entry] != ENT_FREE && e_tenant[entry] == tenant) count++;
    end
    if (with_recent) begin
      foreach (unfinished[index]) if (s_tenant[unfinished[index]] == tenant) count++;
      count += q_recent[tenant].size();
    end
    return count;
  endfunction

  task automatic clear_model();
    s_kind.delete();
    s_waiters.delete();
    s_next_done.delete();
    s_format.delete();
    s_id.delete();
    s_tenant.delete();
    s_key.delete();
    s_updates_merged.delete();
    err_wait.delete();
    unfinished.delete();
    for (int entry = 0; entry < NumMshrs; entry++) begin
      e_state[entry] = ENT_FREE;
      e_admit_at[entry] = -1;
      e_next_beat_at[entry] = -1;
      e_ar_seen[entry] = 1'b0;
      e_beats_sent[entry] = 0;
    end
    for (int rid = 0; rid < NumRespRows; rid++) begin
      w_busy[rid] = 1'b0;
      w_in_mshr[rid] = 1'b0;
      w_free_at[rid] = -1;
    end
    for (int trk = 0; trk < NumTrk; trk++) t_busy[trk] = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      q_res[tenant] = 0;
      q_recent[tenant].delete();
      for (int epoch = 0; epoch < 2; epoch++) begin
        eff_expected[tenant][epoch] = 0;
        eff_observed[tenant][epoch] = 0;
      end
    end
    acc_pipe.delete();
    acc_due.delete();
    admit_used.delete();
    sl_active = 1'b0;
    plan_slot = 1'b0;
    pay_rd_rid = -1;
    fill_rd_entry = -1;
  endtask

  task automatic idle_inputs();
    reserve = '0;
    slot = '0;
    cmd = '0;
    retire_ack = '0;
    admit = '0;
    fill_ready = 1'b0;
    fill_beat = '0;
    fwd_beat = '0;
    write_done = '0;
    rsp_beat_ready = 1'b0;
    pay_rd_ready = 1'b0;
    pay_data = rand_data();
    acc_ready = 1'b0;
    acc_out = '0;
    fill_rd = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Drive: slot pipeline (ingress and tagpipe)
  // ---------------------------------------------------------------------------

  task automatic plan_next_slot();
    int tenant;
    int rid;
    int key_index;
    plan_slot = 1'b0;
    if (cycle + 1 < next_slot_min) return;
    if (sl_active && cycle + 1 < sl_cycle + SlotCycles) return;

    // Hold the merge until its command meets the last R beat at the offset
    if (dir_active && dir_sweep && dir_ops.size() == 1 &&
        (dir_last_beat_at < 0 || cycle + 4 < dir_last_beat_at - dir_offset)) begin
      return;
    end

    // Hold the directed early-B request until a tracker is free for its write
    if (dir_active && dir_early_b && dir_ops.size() > 0 && open_entry_for(keys[0]) < 0 &&
        free_trk() < 0) begin
      return;
    end
    plan_req = 1'b0;
    if (dir_active ? (dir_ops.size() > 0) : (allow_requests && (first_after_reset || chance(
            70
        )))) begin
      key_index = dir_active ? 0 : $urandom_range(NumKeys - 1);
      tenant = key_index % NumTenants;
      rid = free_rid();
      if (rid >= 0 && can_take[tenant]) begin
        plan_req = 1'b1;
        sl_tenant = tenant_t'(tenant);
        sl_key = keys[key_index];
        sl_rid = rid;
        sl_op = (Training && chance(45)) ? OP_UPDATE : OP_LOOKUP;
        if (dir_active) sl_op = dir_ops.pop_front();
        sl_epoch = chance(50);
      end else if (rid >= 0) begin
        n_refused++;
      end
    end
    first_after_reset = 1'b0;
    if (!plan_req && !retire_pending && !chance(10)) return;
    plan_slot = 1'b1;
    if (plan_req) begin
      reserve = '{valid: 1'b1, tenant: sl_tenant};
      q_res[sl_tenant]++;
      w_busy[sl_rid] = 1'b1;
      w_in_mshr[sl_rid] = 1'b0;
      w_done[sl_rid] = 1'b0;
      w_free_at[sl_rid] = -1;
      w_op[sl_rid] = sl_op;
      w_beats[sl_rid] = '0;
      w_acc_issued[sl_rid] = '0;
      w_acc_results[sl_rid] = '0;
      for (int beat = 0; beat < BeatsPerRow; beat++) w_payload[sl_rid][beat] = rand_data();
    end
  endtask

  task automatic start_slot();
    sl_active = 1'b1;
    sl_cycle = cycle;
    sl_req = plan_req;
    sl_taken = 1'b0;
    slot = '0;
    slot.valid = 1'b1;
    slot.req_valid = sl_req;
    if (sl_req) begin
      slot.issue.tenant = sl_tenant;
      slot.issue.key = sl_key;
      slot.issue.tag = tag_t'($urandom);
      slot.issue.opcode = sl_op;
      slot.issue.rid = rid_t'(sl_rid);
      slot.issue.epoch = sl_epoch;
    end else begin
      slot.issue.key = keys[$urandom_range(NumKeys-1)];
    end
    plan_slot = 1'b0;

    // Arm a write of this key that fails in the cycle after the slot
    if (dir_active && dir_early_b && sl_req && open_entry_for(sl_key) < 0) begin
      dir_trk = free_trk();
      if (dir_trk >= 0) begin
        t_busy[dir_trk] = 1'b1;
        t_fired[dir_trk] = 1'b0;
        t_done_at[dir_trk] = cycle + 1;
        t_err[dir_trk] = 1'b1;
      end else begin
        fail("no free tracker for the directed failing write");
      end
    end
  endtask

  function automatic int free_trk();
    for (int trk = 0; trk < NumTrk; trk++) if (!t_busy[trk]) return trk;
    return -1;
  endfunction

  // Pick a pending write for a fill to wait on: one not yet complete, or
  // completed in or after the slot cycle
  function automatic int pick_trk();
    int start = $urandom_range(NumTrk - 1);
    for (int step = 0; step < NumTrk; step++) begin
      int trk = (start + step) % NumTrk;
      if (t_busy[trk] && (!t_fired[trk] || t_fired_cyc[trk] >= sl_cycle)) return trk;
    end
    return -1;
  endfunction

  task automatic add_waiter(int entry, int rid, bit straggler);
    w_in_mshr[rid] = 1'b1;
    w_serial[rid]  = e_serial[entry];
    s_waiters[e_serial[entry]].push_back(rid);
    e_epoch_count[entry][sl_epoch]++;
    for (int beat = 0; beat < BeatsPerRow; beat++) w_expect[rid][beat] = e_cur[entry][beat];
    if (w_op[rid] == OP_UPDATE) begin
      e_changed[entry] = 1'b1;
      if (straggler) s_updates_merged[e_serial[entry]] = 1'b1;
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        e_cur[entry][beat] = lane_add(e_cur[entry][beat], w_payload[rid][beat]);
      end
    end
  endtask

  task automatic decide_slot();
    int entry;
    int trk;
    retire_e outcome;
    cmd = '0;
    retire_ack = '0;

    // Answer the retirement taken in this slot
    if (sl_taken) begin
      entry = sl_retire_id;
      if (entry_failed(entry)) begin
        outcome = RET_ERROR;
      end else begin
        case ($urandom_range(
            2
        ))
          0: outcome = e_has_way[entry] ? RET_ALLOCATE : RET_DROP;
          1: outcome = Training ? RET_WRITE : RET_DROP;
          default: outcome = RET_DROP;
        endcase
        if (e_changed[entry] && outcome == RET_DROP) outcome = RET_WRITE;
      end
      retire_ack = '{
          valid: 1'b1,
          mshr_id: mshr_id_t'(entry),
          outcome: outcome,
          wb_id: wb_id_t'($urandom)
      };
      for (int other = 0; other < NumMshrs; other++) begin
        if (e_state[other] == ENT_ACKED && e_outcome[other] == RET_WRITE &&
            e_wb_id[other] == retire_ack.wb_id) begin
          retire_ack.wb_id = retire_ack.wb_id + 1'b1;
          other = -1;
        end
      end
      e_outcome[entry] = outcome;
      e_wb_id[entry] = retire_ack.wb_id;
      e_copy_mask[entry] = '0;
      e_final_seen[entry] = 1'b0;
      e_state[entry] = ENT_ACKED;
      e_last_cyc[entry] = cycle;
      e_ack_cyc[entry] = cycle;
      n_ret[outcome]++;
      for (int epoch = 0; epoch < 2; epoch++) begin
        eff_expected[e_tenant[entry]][epoch] += e_epoch_count[entry][epoch];
      end
    end

    if (!sl_req) return;
    cmd.valid = 1'b1;
    cmd.tenant = sl_tenant;
    cmd.key = sl_key;
    cmd.rid = rid_t'(sl_rid);
    cmd.opcode = sl_op;
    cmd.epoch = sl_epoch;
    q_res[sl_tenant]--;

    if (sl_exp_hit && (dir_active || chance(88))) begin
      // Merge into the open entry
      entry = sl_exp_id;
      cmd.cmd = MSHR_CMD_MERGE;
      cmd.mshr_id = mshr_id_t'(entry);
      if (e_fill_done_cyc[entry] >= 0) n_straggler++;
      if (dir_sweep) dir_merge_cyc = cycle;
      add_waiter(entry, sl_rid, 1'b1);
      n_merge++;
    end else if (!sl_exp_hit && (dir_active || chance(60))) begin
      // Allocate the entry offered on the free port
      entry = int'(free_id);
      check(free_id == sl_free_id_before, "free_id_o changed between S+2 and S+3");
      if (e_state[entry] != ENT_FREE) begin
        fail($sformatf("free_id_o %0d names an entry still in use", entry));
      end
      cmd.cmd = MSHR_CMD_ALLOC;
      cmd.mshr_id = free_id;
      cmd.addr = addr_t'({$urandom, $urandom}) & ~addr_t'(8'hFF);
      cmd.format = format_e'($urandom_range(1));
      cmd.set = set_t'($urandom);
      cmd.has_way = chance(80);
      cmd.way = way_t'($urandom);
      cmd.victim_valid = chance(60);
      cmd.victim_key = keys[$urandom_range(NumKeys-1)];
      cmd.from_wb = Training && (dir_active ? dir_from_wb : chance(20));
      cmd.wb_id = wb_id_t'($urandom);
      trk = -1;
      if (Training && !cmd.from_wb && chance(35) && !dir_active) trk = pick_trk();
      if (dir_active && dir_early_b) trk = dir_trk;
      cmd.wait_write = trk >= 0;
      cmd.wait_trk = trk_id_t'(trk >= 0 ? trk : $urandom);

      e_state[entry] = ENT_OPEN;
      e_key[entry] = sl_key;
      e_tenant[entry] = sl_tenant;
      e_format[entry] = cmd.format;
      e_addr[entry] = cmd.addr;
      e_set[entry] = cmd.set;
      e_way[entry] = cmd.way;
      e_has_way[entry] = cmd.has_way;
      e_victim_valid[entry] = cmd.victim_valid;
      e_victim_key[entry] = cmd.victim_key;
      e_from_wb[entry] = cmd.from_wb;
      e_wait_write[entry] = cmd.wait_write;
      e_trk[entry] = trk;
      e_changed[entry] = 1'b0;
      e_alloc_cyc[entry] = cycle;
      e_fill_done_cyc[entry] = -1;
      e_ar_seen[entry] = 1'b0;
      e_beats_sent[entry] = 0;
      e_next_beat_at[entry] = -1;
      e_epoch_count[entry] = '{0, 0};
      e_admit_cyc[entry] = -1;
      e_admit_val[entry] = chance(50);
      e_admit_at[entry] = -1;
      if (cmd.has_way || chance(70)) begin
        int delay = $urandom_range(1, AdmitWindow);
        for (int step = 0; step < AdmitWindow && admit_used.exists(cycle + delay); step++) begin
          delay = delay % AdmitWindow + 1;
        end
        e_admit_at[entry] = cycle + delay;
        admit_used[cycle+delay] = 1'b1;
      end
      e_err_beat[entry] = $urandom_range(BeatsPerRow - 1);
      e_kind[entry] = FILL_OK;
      if (cmd.from_wb) begin
        n_from_wb++;
        if (dir_active ? (dir_kind == FILL_FWD_POISON) : chance(12)) begin
          e_kind[entry] = FILL_FWD_POISON;
        end
        if (dir_active) begin
          e_next_beat_at[entry] = cycle + dir_fwd_delay;
          dir_fwd_delay = 1;
        end else begin
          e_next_beat_at[entry] = cycle + $urandom_range(1, 12);
        end
      end else if (cmd.wait_write) begin
        n_wait_write++;
        if (t_err[trk]) e_kind[entry] = FILL_B_ERROR;
        if (t_fired[trk]) begin
          n_b_early++;
          if (t_err[trk]) e_fill_done_cyc[entry] = cycle;
        end
      end else if (dir_active ? (dir_kind == FILL_R_ERROR) : chance(10)) begin
        e_kind[entry] = FILL_R_ERROR;
      end
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        e_fill[entry][beat] = rand_data();
        e_cur[entry][beat]  = e_fill[entry][beat];
      end
      serial_count++;
      e_serial[entry] = serial_count;
      s_kind[serial_count] = e_kind[entry];
      s_waiters[serial_count] = {};
      s_next_done[serial_count] = 0;
      s_format[serial_count] = e_format[entry];
      s_id[serial_count] = entry;
      s_tenant[serial_count] = sl_tenant;
      s_key[serial_count] = sl_key;
      s_updates_merged[serial_count] = 1'b0;
      // A fill cancelled by its write's error is logged by that write, not here
      if (e_kind[entry] == FILL_R_ERROR || e_kind[entry] == FILL_FWD_POISON) begin
        err_wait.push_back(serial_count);
      end
      add_waiter(entry, sl_rid, 1'b0);
      n_alloc++;
    end else begin
      // The request completes elsewhere
      cmd.cmd = MSHR_CMD_RELEASE;
      cmd.mshr_id = mshr_id_t'($urandom);
      w_free_at[sl_rid] = cycle + $urandom_range(1, 6);
      n_release++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drive: memory, write-back buffer, sketch, gradacc, egress, dataarr
  // ---------------------------------------------------------------------------

  task automatic drive_writes();
    int pick;
    write_done = '0;

    // Fire one write completion
    pick = -1;
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (pick < 0 && t_busy[trk] && !t_fired[trk] && t_done_at[trk] <= cycle) pick = trk;
    end
    if (pick >= 0) begin
      write_done = '{valid: 1'b1, trk_id: trk_id_t'(pick), error: t_err[pick]};
      t_fired[pick] = 1'b1;
      t_fired_cyc[pick] = cycle;
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (e_state[entry] != ENT_FREE && e_wait_write[entry] && e_trk[entry] == pick &&
            e_kind[entry] == FILL_B_ERROR && e_fill_done_cyc[entry] < 0) begin
          e_fill_done_cyc[entry] = cycle;
        end
      end
    end

    // Unrelated completions of trackers nobody waits on, then reuse
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (t_busy[trk] && t_fired[trk] && cycle > t_fired_cyc[trk] + 12) begin
        t_busy[trk] = 1'b0;
        for (int entry = 0; entry < NumMshrs; entry++) begin
          if (e_state[entry] != ENT_FREE && e_wait_write[entry] && e_trk[entry] == trk) begin
            e_trk[entry] = -2;
          end
        end
      end
      if (!t_busy[trk] && !dir_active && chance(5)) begin
        t_busy[trk] = 1'b1;
        t_fired[trk] = 1'b0;
        t_done_at[trk] = cycle + $urandom_range(3, 40);
        t_err[trk] = chance(25);
      end
    end
  endtask

  task automatic drive_fills();
    int candidates[$];
    int entry;
    fill_beat  = '0;
    fwd_beat   = '0;
    fill_ready = chance(70);

    // One R beat, beats of one entry in order
    for (int index = 0; index < NumMshrs; index++) begin
      if (e_state[index] != ENT_FREE && !e_from_wb[index] && e_ar_seen[index] &&
          e_beats_sent[index] < BeatsPerRow && e_next_beat_at[index] <= cycle &&
          !(dir_sweep && e_beats_sent[index] == BeatsPerRow - 1 &&
            (dir_last_beat_at < 0 || cycle < dir_last_beat_at))) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() > 0) begin
      entry = candidates[$urandom_range(candidates.size()-1)];
      fill_beat.valid = 1'b1;
      fill_beat.mshr_id = mshr_id_t'(entry);
      fill_beat.beat = beat_t'(e_beats_sent[entry]);
      fill_beat.error = e_kind[entry] == FILL_R_ERROR && e_err_beat[entry] == e_beats_sent[entry];
      fill_beat.data = fill_beat.error ? rand_data() : e_fill[entry][e_beats_sent[entry]];
      e_beats_sent[entry]++;
      e_next_beat_at[entry] = cycle + (chance(60) ? 1 : $urandom_range(2, 8));
      if (e_beats_sent[entry] == BeatsPerRow) e_fill_done_cyc[entry] = cycle;

      // Place the last beat of a swept lookup well after its third. The
      // hold outlasts the directed slots, because the beat can follow the merge.
      if (dir_sweep) begin
        if (e_beats_sent[entry] == BeatsPerRow - 1) dir_last_beat_at = cycle + 16;
        if (e_beats_sent[entry] == BeatsPerRow) dir_last_beat_cyc = cycle;
      end
    end

    // One forwarded beat from the write-back buffer
    candidates.delete();
    for (int index = 0; index < NumMshrs; index++) begin
      if (e_state[index] != ENT_FREE && e_from_wb[index] && e_beats_sent[index] < BeatsPerRow &&
          e_next_beat_at[index] >= 0 && e_next_beat_at[index] <= cycle) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() > 0) begin
      entry = candidates[$urandom_range(candidates.size()-1)];
      fwd_beat.valid = 1'b1;
      fwd_beat.mshr_id = mshr_id_t'(entry);
      fwd_beat.beat = beat_t'(e_beats_sent[entry]);
      fwd_beat.poison = e_kind[entry] == FILL_FWD_POISON &&
                        e_err_beat[entry] == e_beats_sent[entry];
      fwd_beat.data = e_fill[entry][e_beats_sent[entry]];
      e_beats_sent[entry]++;
      e_next_beat_at[entry] = cycle + (chance(70) ? 1 : $urandom_range(2, 4));
      if (e_beats_sent[entry] == BeatsPerRow) e_fill_done_cyc[entry] = cycle;
    end
  endtask

  task automatic drive_admit();
    admit = '0;
    if (admit_used.exists(cycle)) admit_used.delete(cycle);
    for (int entry = 0; entry < NumMshrs; entry++) begin
      if (e_state[entry] != ENT_FREE && e_admit_at[entry] == cycle) begin
        admit = '{valid: 1'b1, mshr_id: mshr_id_t'(entry), admit: e_admit_val[entry]};
        e_admit_cyc[entry] = cycle;
      end
    end
  endtask

  task automatic drive_gradacc();
    acc_out   = '0;
    acc_ready = chance(75);
    if (acc_due.size() > 0 && acc_due[0] == cycle) begin
      acc_out = acc_pipe.pop_front();
      void'(acc_due.pop_front());
      if (acc_out.src == ACC_SRC_MSHR) begin
        w_acc_results[acc_out.rid][acc_out.beat] = 1'b1;
      end
    end
    // Occupy the cycle with a dataarr beat now and then
    if (!acc_ready && chance(50)) begin
      acc_out_t other;
      other = '0;
      other.valid = 1'b1;
      other.src = ACC_SRC_DATAARR;
      other.beat = beat_t'($urandom);
      other.data = rand_data();
      other.mshr_id = mshr_id_t'($urandom_range(NumMshrs - 1));
      other.rid = rid_t'($urandom_range(NumRespRows - 1));
      acc_pipe.push_back(other);
      acc_due.push_back(cycle + AccLatency);
      n_dataarr_acc++;
    end
  endtask

  task automatic drive_egress();
    rsp_beat_ready = chance(70) && (cycle >= dir_stall_until);
    pay_rd_ready   = chance(70);
    if (pay_rd_rid >= 0) pay_data = w_payload[pay_rd_rid][pay_rd_beat];
    else pay_data = rand_data();
    pay_rd_rid = -1;
  endtask

  task automatic drive_dataarr();
    int candidates[$];
    int entry;
    int beat;
    fill_rd = '0;
    for (int index = 0; index < NumMshrs; index++) begin
      if (e_state[index] == ENT_ACKED && e_outcome[index] == RET_ALLOCATE &&
          e_copy_mask[index] != 4'hF && fill_final[index] && cycle > e_ack_cyc[index]) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0 || !chance(60)) return;
    entry = candidates[$urandom_range(candidates.size()-1)];
    do beat = $urandom_range(BeatsPerRow - 1); while (e_copy_mask[entry][beat]);
    fill_rd = '{valid: 1'b1, mshr_id: mshr_id_t'(entry), beat: beat_t'(beat)};
    e_copy_mask[entry][beat] = 1'b1;
    fill_rd_entry = entry;
    fill_rd_beat = beat;
    n_fill_rd++;
  endtask

  task automatic drive_wb_free();
    wb_free_prev = wb_free;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (chance(4)) wb_free[tenant] = ~wb_free[tenant];
      if (!wb_free[tenant] && chance(5)) wb_free[tenant] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Observe
  // ---------------------------------------------------------------------------

  task automatic observe_quota();
    int low;
    int high;
    int sum_high = 0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      while (q_recent[tenant].size() > 0 && q_recent[tenant][0] + int'(FreeSlack) < cycle) begin
        void'(q_recent[tenant].pop_front());
      end
      sum_high += q_res[tenant] + entries_of(tenant, 1'b1);
    end
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      low  = q_res[tenant] + entries_of(tenant, 1'b0);
      high = q_res[tenant] + entries_of(tenant, 1'b1);
      if (low >= int'(tenant_cfg[tenant].mshr_quota.cap) &&
          low >= int'(tenant_cfg[tenant].mshr_quota.min)) begin
        check(!can_take[tenant], $sformatf("tenant %0d may take beyond its cap", tenant));
      end
      if (high < int'(tenant_cfg[tenant].mshr_quota.min) && sum_high < int'(NumMshrs)) begin
        check(can_take[tenant], $sformatf("tenant %0d refused below its minimum", tenant));
      end
    end
  endtask

  task automatic observe_slot();
    int entry;
    check(retire_pending == retire.valid, "retire_pending_o differs from retire_o.valid");
    // Retirement taken in the slot cycle closes the entry to merging
    if (sl_active && cycle == sl_cycle) begin
      if (retire.valid) begin
        entry = int'(retire.mshr_id);
        sl_taken = 1'b1;
        sl_retire_id = entry;
        if (e_state[entry] != ENT_OPEN) begin
          fail($sformatf("retirement offered for entry %0d that is not open", entry));
        end else begin
          check(e_fill_done_cyc[entry] >= 0 && e_fill_done_cyc[entry] < cycle, $sformatf(
                "entry %0d retired before its fill completed", entry));
          if (e_has_way[entry]) begin
            check(e_admit_cyc[entry] >= 0 && e_admit_cyc[entry] < cycle, $sformatf(
                  "entry %0d retired before its admission result", entry));
            check(retire.admit == e_admit_val[entry], "retire admit differs");
          end
          check(retire.tenant == e_tenant[entry], "retire tenant differs");
          check(retire.key == e_key[entry], "retire key differs");
          check(retire.addr == e_addr[entry], "retire addr differs");
          check(retire.set == e_set[entry], "retire set differs");
          check(retire.has_way == e_has_way[entry], "retire has_way differs");
          if (e_has_way[entry]) check(retire.way == e_way[entry], "retire way differs");
          check(retire.victim_valid == e_victim_valid[entry], "retire victim_valid differs");
          // The inference build keeps no victim key, because it writes nothing back
          if (e_victim_valid[entry])
            check(retire.victim_key == (Training ? e_victim_key[entry] : '0),
                  "retire victim_key differs");
          check(retire.fill_error == entry_failed(entry), $sformatf(
                "entry %0d retire fill_error %0b", entry, retire.fill_error));
          if (!entry_failed(entry)) begin
            check(retire.changed == e_changed[entry], $sformatf(
                  "entry %0d retire changed %0b", entry, retire.changed));
            if (e_changed[entry]) begin
              check(wb_free_prev[e_tenant[entry]],
                    "changed row offered without a free write-back entry");
            end
          end
          e_state[entry] = ENT_TAKEN;
        end
      end
      if (sl_req) begin
        entry = open_entry_for(sl_key);
        sl_exp_hit = entry >= 0;
        sl_exp_id = entry;
      end
    end

    // Key match answered one cycle after the slot
    if (sl_active && cycle == sl_cycle + 1 && sl_req) begin
      check(match.hit == sl_exp_hit, $sformatf("match hit %0b expected %0b", match.hit, sl_exp_hit
            ));
      if (sl_exp_hit && match.hit) check(int'(match.mshr_id) == sl_exp_id, "match id differs");
    end
    if (sl_active && cycle == sl_cycle + 2) sl_free_id_before = free_id;
  endtask

  task automatic observe_fill_req();
    int entry;
    if (!(fill_req.valid && fill_ready)) return;
    entry = int'(fill_req.mshr_id);
    if (e_state[entry] == ENT_FREE || e_from_wb[entry] || e_ar_seen[entry]) begin
      fail($sformatf("unexpected fill request for entry %0d", entry));
      return;
    end
    check(fill_req.tenant == e_tenant[entry], "fill request tenant differs");
    check(fill_req.addr == e_addr[entry], "fill request address differs");
    if (e_wait_write[entry]) begin
      check(e_kind[entry] != FILL_B_ERROR, $sformatf("fill %0d sent after a failed write", entry));
      check(e_trk[entry] == -2 || (t_fired[e_trk[entry]] && t_fired_cyc[e_trk[entry]] < cycle),
            $sformatf("fill %0d sent before its write completed", entry));
    end
    e_ar_seen[entry] = 1'b1;
    e_next_beat_at[entry] = cycle + (dir_active ? dir_delay : $urandom_range(3, 40));
  endtask

  task automatic observe_replay();
    int rid;
    int entry;
    int beat;

    // Lookup beats into the response rows. The allocating lookup of a fill
    // that fails on a later R beat may already have sent the beats before it.
    if (rsp_beat.valid && rsp_beat_ready) begin
      rid  = int'(rsp_beat.rid);
      beat = int'(rsp_beat.beat);
      if (!w_busy[rid] || !w_in_mshr[rid] || w_op[rid] != OP_LOOKUP || w_done[rid] ||
          (serial_failed(w_serial[rid]) && !lead_before_error(rid, beat)) || w_beats[rid][beat]) begin
        fail($sformatf("unexpected response beat rid %0d beat %0d", rid, beat));
      end else begin
        check(rsp_beat.data == w_expect[rid][beat], $sformatf(
              "rid %0d beat %0d data differs from the model", rid, beat));
        check(!rsp_beat.poison, "response beat poisoned");
        w_beats[rid][beat] = 1'b1;
      end
    end

    // Payload reads
    if (pay_rd.valid && pay_rd_ready) begin
      rid = int'(pay_rd.rid);
      if (!w_busy[rid] || !w_in_mshr[rid] || w_op[rid] != OP_UPDATE || w_done[rid]) begin
        fail($sformatf("unexpected payload read rid %0d", rid));
      end else begin
        pay_rd_rid  = rid;
        pay_rd_beat = int'(pay_rd.beat);
      end
    end

    // Updates into gradacc. The allocating update of a fill that fails on a
    // later R beat may already have taken the good beats before it.
    if (acc_in.valid && acc_ready) begin
      rid  = int'(acc_in.rid);
      beat = int'(acc_in.beat);
      if (!w_busy[rid] || !w_in_mshr[rid] || w_op[rid] != OP_UPDATE || w_done[rid] ||
          (serial_failed(w_serial[rid]) && !lead_before_error(rid, beat)) ||
          w_acc_issued[rid][beat]) begin
        fail($sformatf("unexpected gradacc beat rid %0d beat %0d", rid, beat));
      end else begin
        check(acc_in.src == ACC_SRC_MSHR && !acc_in.forward && !acc_in.poison,
              "gradacc beat source or flags wrong");
        check(int'(acc_in.mshr_id) == s_id[w_serial[rid]], "gradacc beat names the wrong entry");
        check(acc_in.format == s_format[w_serial[rid]], "gradacc beat format differs");
        check(acc_in.row == w_expect[rid][beat], $sformatf(
              "rid %0d beat %0d row differs: earlier updates not applied", rid, beat));
        check(acc_in.grad == w_payload[rid][beat], $sformatf(
              "rid %0d beat %0d payload differs", rid, beat));
        w_acc_issued[rid][beat] = 1'b1;
        begin
          acc_out_t result;
          result = '0;
          result.valid = 1'b1;
          result.src = ACC_SRC_MSHR;
          result.beat = acc_in.beat;
          result.data = lane_add(acc_in.row, acc_in.grad);
          result.mshr_id = acc_in.mshr_id;
          result.rid = acc_in.rid;
          acc_pipe.push_back(result);
          acc_due.push_back(cycle + AccLatency);
        end
      end
    end

    // Completions, in waiter order within an entry
    if (done.valid) begin
      int serial;
      rid = int'(done.rid);
      if (!w_busy[rid] || !w_in_mshr[rid] || w_done[rid]) begin
        fail($sformatf("unexpected or duplicated completion rid %0d", rid));
      end else begin
        serial = w_serial[rid];
        check(
            s_next_done[serial] < s_waiters[serial].size() &&
              s_waiters[serial][s_next_done[serial]] == rid,
            $sformatf("rid %0d completed out of order in entry %0d", rid, s_id[serial]));
        s_next_done[serial]++;
        foreach (s_key[older]) begin
          if (older < serial && s_key[older] == s_key[serial] &&
              s_next_done[older] < s_waiters[older].size()) begin
            fail($sformatf("rid %0d of entry %0d completed before waiter %0d of an older entry of its key",
                           rid, s_id[serial], s_waiters[older][s_next_done[older]]));
          end
        end
        if (serial_failed(serial)) begin
          check(done.status == ST_POISON, $sformatf("rid %0d of a failed fill not POISON", rid));
          check((w_beats[rid] == '0 && w_acc_issued[rid] == '0) || lead_before_error(rid, 0),
                $sformatf("rid %0d of a failed fill replayed data", rid));
          n_poison++;
          if (w_beats[rid] != '0) n_poison_beats++;
        end else begin
          check(done.status == ST_OKAY, $sformatf("rid %0d status %0d", rid, done.status));
          if (w_op[rid] == OP_LOOKUP) begin
            check(w_beats[rid] == 4'hF, $sformatf("lookup rid %0d completed early", rid));
            n_lookup_ok++;
          end else begin
            check(w_acc_results[rid] == 4'hF, $sformatf("update rid %0d completed early", rid));
            n_update_ok++;
          end
        end
        w_done[rid] = 1'b1;
        w_free_at[rid] = cycle + $urandom_range(1, 8);
        last_progress = cycle;
      end
    end
  endtask

  task automatic observe_retired();
    int entry;

    // Copy-out into a write-back entry
    if (wb_copy.valid) begin
      entry = -1;
      for (int index = 0; index < NumMshrs; index++) begin
        if (e_state[index] == ENT_ACKED && e_outcome[index] == RET_WRITE &&
            e_wb_id[index] == wb_copy.wb_id && !e_copy_mask[index][wb_copy.beat])
          entry = index;
      end
      if (entry < 0) begin
        fail($sformatf("unexpected write-back copy beat to entry %0d", wb_copy.wb_id));
      end else begin
        check(wb_copy.data == e_cur[entry][wb_copy.beat], $sformatf(
              "write-back copy of entry %0d beat %0d differs", entry, wb_copy.beat));
        e_copy_mask[entry][wb_copy.beat] = 1'b1;
        e_last_cyc[entry] = cycle;
        n_wb_copy++;
      end
    end

    // Fill error event, once per failed entry
    if (err.valid) begin
      entry = -1;
      foreach (err_wait[index]) begin
        if (entry < 0 && s_key[err_wait[index]] == err.key &&
            s_tenant[err_wait[index]] == err.tenant)
          entry = index;
      end
      check(err.code == ERR_FILL, "error event code differs");
      if (entry < 0) fail("unexpected or duplicated fill error event");
      else err_wait.delete(entry);
    end

    // Effects per tenant and epoch never run ahead of the acks
    for (int epoch = 0; epoch < 2; epoch++) begin
      if (effect[epoch].valid) begin
        check(effect[epoch].epoch == epoch[0], "effect epoch differs from its position");
        eff_observed[effect[epoch].tenant][epoch] += int'(effect[epoch].count);
        check(
            eff_observed[effect[epoch].tenant][epoch] <= eff_expected[effect[epoch].tenant][epoch],
            "effect before its retirement");
      end
    end

    // Final buffer must carry every update
    for (int index = 0; index < NumMshrs; index++) begin
      if (e_state[index] == ENT_ACKED && e_outcome[index] == RET_ALLOCATE && fill_final[index] &&
          !e_final_seen[index]) begin
        e_final_seen[index] = 1'b1;
        for (int position = 0; position < s_waiters[e_serial[index]].size(); position++) begin
          int rid = s_waiters[e_serial[index]][position];
          if (w_op[rid] == OP_UPDATE && w_busy[rid] && w_in_mshr[rid] &&
              w_serial[rid] == e_serial[index]) begin
            check(w_acc_results[rid] == 4'hF, $sformatf(
                  "entry %0d final before update rid %0d finished", index, rid));
          end
        end
      end
    end

    // Entries that finished every observable step are free
    for (int index = 0; index < NumMshrs; index++) begin
      bit copy_done;
      if (e_state[index] != ENT_ACKED) continue;
      copy_done = (e_outcome[index] == RET_ALLOCATE || e_outcome[index] == RET_WRITE) ?
                  e_copy_mask[index] == 4'hF : 1'b1;
      if (copy_done) begin
        if (entry_failed(index) && s_updates_merged[e_serial[index]]) n_err_merged_update++;
        if (e_kind[index] == FILL_R_ERROR) n_r_err++;
        if (e_kind[index] == FILL_B_ERROR) n_b_err++;
        if (e_kind[index] == FILL_FWD_POISON) n_fwd_poison++;
        e_state[index] = ENT_FREE;
        unfinished.push_back(e_serial[index]);
      end
    end

    // Occupants whose waiters all completed and whose error was reported
    for (int index = unfinished.size() - 1; index >= 0; index--) begin
      int serial = unfinished[index];
      bit reported = 1'b1;
      foreach (err_wait[position]) if (err_wait[position] == serial) reported = 1'b0;
      if (reported && s_next_done[serial] == s_waiters[serial].size()) begin
        q_recent[s_tenant[serial]].push_back(cycle);
        unfinished.delete(index);
      end
    end
  endtask

  task automatic observe_fill_data(int entry, int beat);
    check(fill_data == e_cur[entry][beat], $sformatf(
          "fill buffer copy of entry %0d beat %0d differs", entry, beat));
    e_last_cyc[entry] = cycle;
  endtask

  task automatic free_rows();
    for (int rid = 0; rid < NumRespRows; rid++) begin
      if (w_busy[rid] && w_free_at[rid] >= 0 && w_free_at[rid] <= cycle) begin
        w_busy[rid] = 1'b0;
        w_in_mshr[rid] = 1'b0;
        w_free_at[rid] = -1;
      end
    end
  endtask

  function automatic bit model_idle();
    for (int entry = 0; entry < NumMshrs; entry++) if (e_state[entry] != ENT_FREE) return 1'b0;
    for (int rid = 0; rid < NumRespRows; rid++) if (w_busy[rid]) return 1'b0;
    return !(sl_active && sl_req) && !plan_slot && unfinished.size() == 0 && err_wait.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive at the falling edge, observe what the rising edge takes
  // ---------------------------------------------------------------------------

  task automatic run_cycle();
    int read_entry;
    int read_beat;
    @(negedge clk);
    cycle++;
    read_entry = fill_rd_entry;
    read_beat = fill_rd_beat;
    fill_rd_entry = -1;
    reserve = '0;
    slot = '0;

    observe_quota();
    free_rows();
    drive_wb_free();
    drive_writes();
    if (sl_active && cycle == sl_cycle + 3) decide_slot();
    else begin
      cmd = '0;
      retire_ack = '0;
    end
    if (sl_active && cycle >= sl_cycle + 3) sl_active = 1'b0;
    if (plan_slot) start_slot();
    else plan_next_slot();
    drive_fills();
    drive_admit();
    drive_gradacc();
    drive_egress();
    drive_dataarr();

    #1;
    observe_slot();
    observe_fill_req();
    observe_replay();
    if (read_entry >= 0) observe_fill_data(read_entry, read_beat);
    observe_retired();

    if (model_idle()) last_progress = cycle;
    if (cycle - last_progress > int'(StallCycles)) begin
      $fatal(1, "%s: FAIL, no completion for %0d cycles (watchdog)", Name, StallCycles);
    end
    if (cycle > int'(WatchdogCycles)) $fatal(1, "%s: FAIL, cycle watchdog", Name);
  endtask

  task automatic run_slots(int slots);
    int start = n_alloc + n_merge + n_release;
    while (n_alloc + n_merge + n_release - start < slots) begin
      run_cycle();
      if (cycle % 2000 == 0) begin
        $display("%s: cycle %0d, %0d requests, %0d lookups, %0d updates, %0d poisoned", Name,
                 cycle, n_alloc + n_merge + n_release, n_lookup_ok, n_update_ok, n_poison);
      end
    end
  endtask

  task automatic drain();
    int quiet = 0;
    allow_requests = 1'b0;
    while (quiet < 50) begin
      run_cycle();
      quiet = model_idle() ? quiet + 1 : 0;
    end
    allow_requests = 1'b1;
  endtask

  task automatic check_reset_outputs();
    check(
        !fill_req.valid && !rsp_beat.valid && !pay_rd.valid && !acc_in.valid && !done.valid &&
          !err.valid && !retire.valid && !retire_pending && !wb_copy.valid &&
          !effect[0].valid && !effect[1].valid,
        "output valid during reset");
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences on key 0
  // ---------------------------------------------------------------------------

  task automatic run_directed(string title, fill_kind_e kind, bit early_b, opcode_e ops[$],
                              int expect_poison);
    int poison_before;
    int merges_before;
    $display("%s: directed, %s", Name, title);
    drain();
    poison_before = n_poison;
    merges_before = n_merge;
    dir_active = 1'b1;
    dir_kind = kind;
    dir_early_b = early_b;
    dir_ops = ops;
    while (dir_ops.size() > 0 || plan_slot || sl_active) run_cycle();
    dir_active = 1'b0;
    drain();
    check(n_merge - merges_before == ops.size() - 1, $sformatf(
          "%s: %0d merges", title, n_merge - merges_before));
    check(n_poison - poison_before == expect_poison, $sformatf(
          "%s: %0d poisoned", title, n_poison - poison_before));
  endtask

  // Copy a row from a write-back entry for lookups of one key while egress
  // stalls. The first MSHR retires with waiters still to answer, the next
  // lookup copies into a second MSHR, and egress resumes once both fills are
  // done, so the second MSHR's waiters must wait for the first's.
  task automatic run_forward_behind_closed();
    int lookups = 20;
    int merges_before;
    int allocs_before;
    opcode_e ops[$];
    string title = "lookups copied from a write-back entry behind a retired copy";
    $display("%s: directed, %s", Name, title);
    drain();
    merges_before = n_merge;
    allocs_before = n_alloc;
    for (int index = 0; index < lookups; index++) ops.push_back(OP_LOOKUP);
    dir_active = 1'b1;
    dir_kind = FILL_OK;
    dir_early_b = 1'b0;
    dir_from_wb = 1'b1;
    dir_fwd_delay = 60;
    dir_stall_until = cycle + 160;
    dir_ops = ops;
    while (dir_ops.size() > 0 || plan_slot || sl_active) run_cycle();
    dir_active = 1'b0;
    dir_from_wb = 1'b0;
    drain();
    dir_stall_until = -1;
    check(n_alloc - allocs_before >= 2, $sformatf(
          "%s: %0d allocations, wanted a second MSHR", title, n_alloc - allocs_before));
    check(n_alloc + n_merge - allocs_before - merges_before == lookups, $sformatf(
          "%s: %0d lookups decided", title, n_alloc + n_merge - allocs_before - merges_before));
  endtask

  // Merge a second lookup from four cycles before to four cycles after the
  // allocating lookup's last R beat, which unlinks it when taken
  task automatic run_merge_sweep();
    for (int offset = -4; offset <= 4; offset++) begin
      dir_sweep = 1'b1;
      dir_offset = offset;
      dir_last_beat_at = -1;
      dir_last_beat_cyc = -1;
      dir_merge_cyc = -1;
      run_directed($sformatf("merged lookup, allocating lookup's last beat %0d cycles after it",
                             offset), FILL_OK, 1'b0, '{OP_LOOKUP, OP_LOOKUP}, 0);
      dir_sweep = 1'b0;
      check(dir_last_beat_cyc - dir_merge_cyc == offset, $sformatf(
            "merge sweep: last beat %0d cycles after the merge, wanted %0d",
            dir_last_beat_cyc - dir_merge_cyc, offset));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    for (int key = 0; key < NumKeys; key++) begin
      keys[key] = key_t'({$urandom, $urandom});
    end
    tenant_cfg = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) tenant_cfg[tenant].way_mask = '1;
    tenant_cfg[0].mshr_quota = '{min: 8'd2, cap: 8'd6};
    tenant_cfg[1].mshr_quota = '{min: 8'd2, cap: 8'd16};
    tenant_cfg[2].mshr_quota = '{min: 8'd1, cap: 8'd3};
    tenant_cfg[3].mshr_quota = '{min: 8'd0, cap: 8'd16};
    wb_free = '1;
    wb_free_prev = '1;
    clear_model();
    idle_inputs();

    repeat (3) @(negedge clk);
    check_reset_outputs();
    @(posedge clk);
    #2 rst_n = 1'b1;
    first_after_reset = 1'b1;

    $display("%s: phase 1, %0d random slots", Name, PhaseSlots);
    run_slots(PhaseSlots);

    // Reset in mid-traffic, then a request in the first cycle after it
    $display("%s: reset under traffic at cycle %0d", Name, cycle);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    repeat (3) begin
      @(negedge clk);
      #1;
      check_reset_outputs();
    end
    @(posedge clk);
    #2 rst_n = 1'b1;
    first_after_reset = 1'b1;
    last_progress = cycle;

    $display("%s: phase 2, %0d random slots", Name, PhaseSlots);
    run_slots(PhaseSlots);

    if (Training) begin
      run_directed("fill error with merged updates", FILL_R_ERROR, 1'b0,
                   '{OP_UPDATE, OP_UPDATE, OP_LOOKUP, OP_UPDATE}, 4);
      run_directed("write error between slot and allocation", FILL_B_ERROR, 1'b1,
                   '{OP_LOOKUP, OP_UPDATE}, 2);
      run_directed("merged updates then lookups replayed in order", FILL_OK, 1'b0,
                   '{OP_UPDATE, OP_LOOKUP, OP_UPDATE, OP_UPDATE, OP_LOOKUP}, 0);
      run_directed("eight waiters chained behind an allocating update", FILL_OK, 1'b0,
                   '{OP_UPDATE, OP_UPDATE, OP_LOOKUP, OP_UPDATE, OP_LOOKUP, OP_LOOKUP, OP_UPDATE,
                     OP_UPDATE}, 0);
      run_directed("eight waiters chained behind an allocating lookup", FILL_OK, 1'b0,
                   '{OP_LOOKUP, OP_UPDATE, OP_UPDATE, OP_LOOKUP, OP_UPDATE, OP_LOOKUP, OP_UPDATE,
                     OP_LOOKUP}, 0);
      run_directed("fill error behind an allocating lookup", FILL_R_ERROR, 1'b0,
                   '{OP_LOOKUP, OP_UPDATE, OP_LOOKUP}, 3);
      run_merge_sweep();
      run_forward_behind_closed();
    end else begin
      run_directed("fill error with merged lookups", FILL_R_ERROR, 1'b0,
                   '{OP_LOOKUP, OP_LOOKUP, OP_LOOKUP}, 3);
    end
    $display("%s: draining at cycle %0d", Name, cycle);
    drain();

    // Everything returned
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        check(eff_observed[tenant][epoch] == eff_expected[tenant][epoch], $sformatf(
              "tenant %0d epoch %0d effects %0d expected %0d",
              tenant,
              epoch,
              eff_observed[tenant][epoch],
              eff_expected[tenant][epoch]
              ));
      end
    end
    check(can_take == '1, "quota not returned after drain");

    $display("%s: %0d allocs, %0d merges (%0d after the fill), %0d releases, %0d refusals", Name,
             n_alloc, n_merge, n_straggler, n_release, n_refused);
    $display("%s: %0d lookups, %0d updates, %0d poisoned completions (%0d lookups after beats)",
             Name, n_lookup_ok, n_update_ok, n_poison, n_poison_beats);
    $display(
        "%s: fill errors R %0d, B %0d (%0d waits on an early B), forward poison %0d, with merged updates %0d",
        Name, n_r_err, n_b_err, n_b_early, n_fwd_poison, n_err_merged_update);
    $display("%s: retirements allocate %0d, drop %0d, write %0d, error %0d", Name,
             n_ret[RET_ALLOCATE], n_ret[RET_DROP], n_ret[RET_WRITE], n_ret[RET_ERROR]);
    $display(
        "%s: %0d fill reads, %0d write-back copies, %0d forwarded fills, %0d fills after a write",
        Name, n_fill_rd, n_wb_copy, n_from_wb, n_wait_write);
    $display("%s: %0d checks", Name, checks);

    if (n_lookup_ok < 500 || n_straggler < 50 || n_r_err < 10 || n_ret[RET_ALLOCATE] < 50 ||
        n_ret[RET_DROP] < 20 ||
        (Training && (n_update_ok < 400 || n_b_err < 10 || n_fwd_poison < 5 ||
                      n_err_merged_update < 3 || n_b_early < 5 || n_ret[RET_WRITE] < 50))) begin
      $error("%s: too little traffic exercised the unit", Name);
      errors++;
    end
    if (errors == 0) $display("%s: PASS", Name);
    else $fatal(1, "%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
