// Sketch unit test

module tb_sketch;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned Rows = SketchRows;
  localparam int unsigned Counters = SketchWords * SketchCountersPerWord;
  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned AdmitLimit = 12;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  tenant_cfg_t [NumTenants-1:0] cfg;
  key_info_t                    key_info;
  admit_req_t                   admit_req;
  victim_idx_t                  victim_idx;
  admit_t                       admit;
  logic        [NumTenants-1:0] ctr_admit;
  logic        [NumTenants-1:0] ctr_reject;

  bzt_sketch #(
      .NumTenants(NumTenants)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tenant_cfg_i(cfg),
      .key_info_i  (key_info),
      .admit_req_i (admit_req),
      .victim_idx_i(victim_idx),
      .admit_o     (admit),
      .ctr_admit_o (ctr_admit),
      .ctr_reject_o(ctr_reject)
  );

  always #5 clk = ~clk;

  // Reference counters, four rows
  byte unsigned model_count  [      Rows] [Counters];
  bit           model_epoch  [NumTenants];
  int           model_lookups[NumTenants];
  bit           flip_expected[NumTenants];
  bit           flip_deferred[NumTenants];

  // Expected admissions
  typedef struct {
    int mshr_id;
    int tenant;
    bit admit;
    longint asked;
  } expect_t;
  expect_t expect_queue        [         $];

  // Pending model steps
  bit      key_pending;
  int      key_tenant;
  bit      key_lookup;
  int      key_index           [      Rows];
  int      key_estimate;
  bit      key_estimate_valid;
  bit      miss_waiting;
  int      miss_mshr;
  int      miss_tenant;
  int      miss_estimate;
  longint  miss_asked;
  bit      victim_pending;
  int      victim_owner;
  int      victim_index        [      Rows];

  longint  cycle = 0;
  int      errors = 0;
  int      checks = 0;
  int      lookups = 0;
  int      updates = 0;
  int      admissions = 0;
  int      victim_compares = 0;
  int      waiting_halved = 0;
  int      flips = 0;
  int      deferrals = 0;
  int      drops_seen = 0;
  int      resets = 0;
  bit      monitor_on = 1'b0;

  // Last key, for back-to-back repeats
  int      last_tenant = 0;
  int      traffic_tenants = NumTenants;
  int      last_index          [      Rows];

  int      ctr_admit_seen      [NumTenants];
  int      ctr_reject_seen     [NumTenants];
  int      ctr_admit_expected  [NumTenants];
  int      ctr_reject_expected [NumTenants];

  // -------------------------------------------------------------------------
  // Model
  // -------------------------------------------------------------------------

  function automatic int region_words(int tenant);
    int log2_words = int'(cfg[tenant].sketch_log2_words);
    if (log2_words > SketchWordIdxW) log2_words = SketchWordIdxW;
    return 1 << log2_words;
  endfunction

  function automatic void model_reset();
    foreach (model_count[row, index]) model_count[row][index] = 0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      model_epoch[tenant]   = 1'b0;
      model_lookups[tenant] = 0;
      flip_expected[tenant] = 1'b0;
      flip_deferred[tenant] = 1'b0;
    end
    expect_queue.delete();
    key_pending = 1'b0;
    key_estimate_valid = 1'b0;
    miss_waiting = 1'b0;
    victim_pending = 1'b0;
  endfunction

  function automatic void model_halve(int tenant);
    int base = int'(cfg[tenant].sketch_base);
    for (int row = 0; row < Rows; row++) begin
      for (int word = 0; word < region_words(tenant); word++) begin
        for (int counter = 0; counter < SketchCountersPerWord; counter++) begin
          int index = ((base + word) % SketchWords) * SketchCountersPerWord + counter;
          model_count[row][index] = model_count[row][index] >> 1;
        end
      end
    end
  endfunction

  // Conservative update; the estimate includes the lookup's own increment
  function automatic int model_access(bit lookup, int index[Rows]);
    int low = 15;
    for (int row = 0; row < Rows; row++) begin
      if (model_count[row][index[row]] < low) low = model_count[row][index[row]];
    end
    if (!lookup) return low;
    if (low == 15) return 15;
    for (int row = 0; row < Rows; row++) begin
      if (model_count[row][index[row]] == low) model_count[row][index[row]] = low + 1;
    end
    return low + 1;
  endfunction

  function automatic int model_estimate(int index[Rows]);
    int low = 15;
    for (int row = 0; row < Rows; row++) begin
      if (model_count[row][index[row]] < low) low = model_count[row][index[row]];
    end
    return low;
  endfunction

  // Step the model at the end of every cycle, from the inputs and the
  // epochs seen in that cycle
  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      cycle++;
      // Apply epoch flips seen in this cycle
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (dut.epoch_q[tenant] !== model_epoch[tenant]) begin
          if (!flip_expected[tenant] && !flip_deferred[tenant]) begin
            $error("tenant %0d aged after %0d lookups, window %0d", tenant, model_lookups[tenant],
                   cfg[tenant].aging_window);
            errors++;
          end
          model_halve(tenant);
          // A miss waiting for its victim compares on the halved scale too
          if (miss_waiting && (miss_tenant == tenant)) begin
            miss_estimate = miss_estimate >> 1;
            waiting_halved++;
          end
          model_epoch[tenant]   = dut.epoch_q[tenant];
          model_lookups[tenant] = 0;
          flip_expected[tenant] = 1'b0;
          flip_deferred[tenant] = 1'b0;
          flips++;
          checks++;
        end else if (flip_expected[tenant]) begin
          $error("tenant %0d did not age after %0d lookups", tenant, model_lookups[tenant]);
          errors++;
          flip_expected[tenant] = 1'b0;
        end
      end

      // Victim estimate, computed one cycle after its read
      if (victim_pending) begin
        automatic int estimate = model_estimate(victim_index);
        expect_t entry;
        victim_pending = 1'b0;
        entry.mshr_id = miss_mshr;
        entry.tenant = miss_tenant;
        entry.admit = (miss_estimate > estimate);
        entry.asked = miss_asked;
        expect_queue.push_back(entry);
        victim_compares++;
        miss_waiting = 1'b0;
      end

      // Key counters, computed one cycle after their read
      key_estimate_valid = 1'b0;
      if (key_pending) begin
        key_pending = 1'b0;
        key_estimate = model_access(key_lookup, key_index);
        key_estimate_valid = 1'b1;
        if (key_lookup && (cfg[key_tenant].aging_window != 0)) begin
          model_lookups[key_tenant]++;
          if (model_lookups[key_tenant] >= int'(cfg[key_tenant].aging_window)) begin
            if (dut.tenant_sweeping[key_tenant]) begin
              if (!flip_deferred[key_tenant]) deferrals++;
              flip_deferred[key_tenant] = 1'b1;
            end else begin
              flip_expected[key_tenant] = 1'b1;
            end
          end
        end
      end
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (flip_deferred[tenant] && !dut.tenant_sweeping[tenant]) begin
          flip_expected[tenant] = 1'b1;
        end
      end

      // Admission request of the miss whose key was computed this cycle
      if (admit_req.valid) begin
        expect_t entry;
        if (!key_estimate_valid) begin
          $error("admission request without a key in the cycle before");
          errors++;
        end
        entry.mshr_id = admit_req.mshr_id;
        entry.tenant  = admit_req.tenant;
        entry.asked   = cycle;
        if (admit_req.free_way || !admit_req.has_victim) begin
          entry.admit = admit_req.free_way;
          expect_queue.push_back(entry);
        end else begin
          miss_waiting = 1'b1;
          miss_mshr = admit_req.mshr_id;
          miss_tenant = admit_req.tenant;
          miss_estimate = key_estimate;
          miss_asked = cycle;
        end
      end

      // Victim indices read this cycle
      if (victim_idx.valid && miss_waiting && (victim_idx.mshr_id == miss_mshr)) begin
        victim_pending = 1'b1;
        victim_owner   = victim_idx.owner;
        for (int row = 0; row < Rows; row++) victim_index[row] = victim_idx.sketch_idx[row];
      end

      // Key read this cycle
      if (key_info.valid && key_info.slot.req_valid && (key_info.check == KH_OK)) begin
        key_pending = 1'b1;
        key_tenant  = key_info.slot.issue.tenant;
        key_lookup  = (key_info.slot.issue.opcode == OP_LOOKUP);
        for (int row = 0; row < Rows; row++) key_index[row] = key_info.sketch_idx[row];
      end

      // Check admission answers
      if (admit.valid) begin
        if (expect_queue.size() == 0) begin
          $error("unexpected admission answer for mshr %0d", admit.mshr_id);
          errors++;
        end else begin
          automatic expect_t entry = expect_queue.pop_front();
          if ((admit.mshr_id != mshr_id_t'(entry.mshr_id)) || (admit.admit != entry.admit)) begin
            $error("admission mshr %0d admit %0b, expected mshr %0d admit %0b", admit.mshr_id,
                   admit.admit, entry.mshr_id, entry.admit);
            errors++;
          end
          if (cycle - entry.asked > AdmitLimit) begin
            $error("admission of mshr %0d took %0d cycles", entry.mshr_id, cycle - entry.asked);
            errors++;
          end
          if (entry.admit) ctr_admit_expected[entry.tenant]++;
          else ctr_reject_expected[entry.tenant]++;
          admissions++;
          checks++;
        end
      end
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        ctr_admit_seen[tenant] += int'(ctr_admit[tenant]);
        ctr_reject_seen[tenant] += int'(ctr_reject[tenant]);
      end
      drops_seen += $countones(dut.sweep_cancel);
      if (cycle > MaxCycles) $fatal(1, "tb_sketch: watchdog at cycle %0d", cycle);
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  function automatic int pick_index(int tenant, int row);
    int word = (int'(cfg[tenant].sketch_base) + $urandom_range(
        region_words(tenant) - 1, 0
    )) % SketchWords;
    return word * SketchCountersPerWord + $urandom_range(SketchCountersPerWord - 1, 0);
  endfunction

  // One slot: key at S+2, admission at S+3, victim at S+5
  task automatic run_slot(int gap, int repeat_percent, int miss_percent);
    key_info_t   key;
    admit_req_t  request;
    victim_idx_t victim;
    bit          counted;
    int          tenant;
    key = '0;
    request = '0;
    victim = '0;
    tenant = $urandom_range(traffic_tenants - 1, 0);
    key.valid = 1'b1;
    key.slot.valid = 1'b1;
    key.slot.req_valid = ($urandom_range(99, 0) < 95);
    key.check = ($urandom_range(99, 0) < 95) ? KH_OK : kh_check_e'($urandom_range(3, 1));
    key.slot.issue.opcode = ($urandom_range(99, 0) < 70) ? OP_LOOKUP : OP_UPDATE;
    if ($urandom_range(99, 0) < repeat_percent) begin
      tenant = last_tenant;
      for (int row = 0; row < Rows; row++) key.sketch_idx[row] = SketchIdxW'(last_index[row]);
    end else begin
      for (int row = 0; row < Rows; row++) begin
        last_index[row] = pick_index(tenant, row);
        key.sketch_idx[row] = SketchIdxW'(last_index[row]);
      end
    end
    last_tenant = tenant;
    key.slot.issue.tenant = tenant_t'(tenant);
    key.slot.issue.key = key_t'({$urandom, $urandom});
    counted = key.slot.req_valid && (key.check == KH_OK);
    if (counted) begin
      if (key.slot.issue.opcode == OP_LOOKUP) lookups++;
      else updates++;
    end
    if (counted && ($urandom_range(99, 0) < miss_percent)) begin
      request.valid = 1'b1;
      request.mshr_id = mshr_id_t'($urandom_range(MaxMshrs - 1, 0));
      request.tenant = tenant_t'(tenant);
      request.free_way = ($urandom_range(99, 0) < 20);
      request.has_victim = ($urandom_range(99, 0) < 90);
      if (request.has_victim || ($urandom_range(99, 0) < 10)) begin
        int owner = $urandom_range(traffic_tenants - 1, 0);
        victim.valid   = 1'b1;
        victim.mshr_id = request.mshr_id;
        victim.owner   = tenant_t'(owner);
        for (int row = 0; row < Rows; row++) begin
          // Sometimes share the key's words to see its own increment
          if ((owner == tenant) && ($urandom_range(99, 0) < 25)) begin
            victim.sketch_idx[row] = key.sketch_idx[row];
          end else begin
            victim.sketch_idx[row] = SketchIdxW'(pick_index(owner, row));
          end
        end
      end
    end
    key_info <= key;
    @(posedge clk);
    key_info  <= '0;
    admit_req <= request;
    @(posedge clk);
    admit_req <= '0;
    @(posedge clk);
    victim_idx <= victim;
    @(posedge clk);
    victim_idx <= '0;
    repeat (gap - 4) @(posedge clk);
  endtask

  // Give each tenant a region of its own, and a window
  task automatic configure(int max_log2, int window_low, int window_high, int off_percent);
    int next_base = $urandom_range(64, 0);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      int log2_words = $urandom_range(max_log2, 0);
      cfg[tenant] = '0;
      cfg[tenant].weight = 4'd1;
      cfg[tenant].sketch_base = sketch_word_idx_t'(next_base);
      cfg[tenant].sketch_log2_words = SketchLog2W'(log2_words);
      cfg[tenant].aging_window = ($urandom_range(99, 0) < off_percent) ? '0 :
          AgingWindowW'($urandom_range(window_high, window_low));
      $display("tb_sketch: tenant %0d region %0d + %0d words, window %0d", tenant, next_base,
               1 << log2_words, cfg[tenant].aging_window);
      next_base += (1 << log2_words) + $urandom_range(8, 0);
    end
  endtask

  // Give tenant 0 a region size field above the sketch, which acts as the whole sketch, and keep
  // the other tenants without traffic or aging, since their regions overlap it
  task automatic configure_wide(int window_low, int window_high);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      cfg[tenant] = '0;
      cfg[tenant].weight = 4'd1;
      cfg[tenant].sketch_base = sketch_word_idx_t'($urandom_range(SketchWords - 1, 0));
    end
    cfg[0].sketch_log2_words = SketchLog2W'($urandom_range((1 << SketchLog2W) - 1, SketchWordIdxW + 1));
    cfg[0].aging_window = AgingWindowW'($urandom_range(window_high, window_low));
    $display("tb_sketch: tenant 0 region %0d, log2 size field %0d, window %0d", cfg[0].sketch_base,
             cfg[0].sketch_log2_words, cfg[0].aging_window);
  endtask

  task automatic apply_reset(int cycles);
    monitor_on = 1'b0;
    rst_n <= 1'b0;
    key_info <= '0;
    admit_req <= '0;
    victim_idx <= '0;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    monitor_on = 1'b1;
    resets++;
  endtask

  function automatic sketch_word_t ram_word(int row, int word);
    case (row)
      0: return dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[word];
      1: return dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[word];
      2: return dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[word];
      default: return dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[word];
    endcase
  endfunction

  function automatic bit ram_written(int row, int word);
    case (row)
      0: return dut.g_bank[0].u_bank.written_q[word];
      1: return dut.g_bank[1].u_bank.written_q[word];
      2: return dut.g_bank[2].u_bank.written_q[word];
      default: return dut.g_bank[3].u_bank.written_q[word];
    endcase
  endfunction

  // Wait for the sweeps, then compare every counter with the model
  task automatic check_counters(string phase);
    int waited = 0;
    int mismatches = 0;
    int owner[SketchWords];
    while ((dut.sweep_wait_q != '0) || dut.sweep_active_q || (dut.age_due_q != '0) ||
           (dut.clear_busy != '0) || (expect_queue.size() != 0)) begin
      @(posedge clk);
      waited++;
      if (waited > 100_000) $fatal(1, "tb_sketch: sweeps did not finish in %s", phase);
    end
    repeat (2) @(posedge clk);
    foreach (owner[word]) owner[word] = -1;
    for (int tenant = 0; tenant < traffic_tenants; tenant++) begin
      for (int word = 0; word < region_words(tenant); word++) begin
        owner[(int'(cfg[tenant].sketch_base)+word)%SketchWords] = tenant;
      end
    end
    for (int row = 0; row < Rows; row++) begin
      for (int word = 0; word < SketchWords; word++) begin
        sketch_word_t stored = ram_word(row, word);
        if (!ram_written(row, word)) begin
          $error("%s: row %0d word %0d never cleared", phase, row, word);
          mismatches++;
          continue;
        end
        if ((owner[word] >= 0) && (stored.epoch !== model_epoch[owner[word]])) begin
          $error("%s: row %0d word %0d epoch %0b, tenant %0d epoch %0b", phase, row, word,
                 stored.epoch, owner[word], model_epoch[owner[word]]);
          mismatches++;
        end
        for (int counter = 0; counter < SketchCountersPerWord; counter++) begin
          int expected = model_count[row][word*SketchCountersPerWord+counter];
          if (stored.count[counter] !== 4'(expected)) begin
            if (mismatches < 20) begin
              $error("%s: row %0d word %0d counter %0d is %0d, expected %0d", phase, row, word,
                     counter, stored.count[counter], expected);
            end
            mismatches++;
          end
          checks++;
        end
      end
    end
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if ((ctr_admit_seen[tenant] != ctr_admit_expected[tenant]) ||
          (ctr_reject_seen[tenant] != ctr_reject_expected[tenant])) begin
        $error("%s: tenant %0d admit/reject pulses %0d/%0d, expected %0d/%0d", phase, tenant,
               ctr_admit_seen[tenant], ctr_reject_seen[tenant], ctr_admit_expected[tenant],
               ctr_reject_expected[tenant]);
        mismatches++;
      end
      checks++;
    end
    errors += mismatches;
    $display("tb_sketch: %s counters checked, %0d mismatches", phase, mismatches);
  endtask

  task automatic run_phase(string phase, int slots, int gap_max, int repeat_percent,
                           int miss_percent);
    $display("tb_sketch: phase %s, %0d slots", phase, slots);
    for (int slot = 0; slot < slots; slot++) begin
      run_slot($urandom_range(gap_max, 4), repeat_percent, miss_percent);
      if ((slot + 1) % 5000 == 0) begin
        $display("tb_sketch: %s %0d slots, %0d admissions, %0d flips, %0d errors", phase, slot + 1,
                 admissions, flips, errors);
      end
    end
  endtask

  initial begin
    int wide_flips;
    $display("tb_sketch: start");
    cfg = '0;
    key_info = '0;
    admit_req = '0;
    victim_idx = '0;
    foreach (ctr_admit_seen[tenant]) begin
      ctr_admit_seen[tenant] = 0;
      ctr_reject_seen[tenant] = 0;
      ctr_admit_expected[tenant] = 0;
      ctr_reject_expected[tenant] = 0;
    end

    // Random traffic, lookups from the first cycle after reset
    configure(6, 30, 300, 25);
    apply_reset(4);
    run_phase("random", 12000, 8, 30, 60);
    check_counters("random");

    // Tiny regions and windows: sweeps race with increments of their words
    configure(1, 2, 6, 0);
    apply_reset(3);
    run_phase("sweep race", 8000, 5, 50, 50);
    check_counters("sweep race");

    // Reset in mid-traffic, then lookups during the clear
    configure(4, 10, 60, 0);
    apply_reset(2);
    run_phase("before reset", 300, 6, 30, 50);
    apply_reset(3);
    run_phase("during clear", 400, 4, 40, 50);
    check_counters("after reset");

    // Back-to-back lookups of one key at full slot rate
    configure(3, 40, 80, 0);
    apply_reset(2);
    run_phase("same key", 3000, 4, 90, 40);
    check_counters("same key");

    // A region size field above the sketch, swept as the whole sketch
    configure_wide(200, 600);
    traffic_tenants = 1;
    apply_reset(2);
    wide_flips = flips;
    run_phase("wide region", 6000, 6, 30, 50);
    check_counters("wide region");
    $display("tb_sketch: wide region aged %0d times", flips - wide_flips);
    if (flips - wide_flips < 2) $fatal(1, "tb_sketch: the wide region was not aged twice");
    traffic_tenants = NumTenants;

    $display("tb_sketch: %0d checks, %0d lookups, %0d updates, %0d admissions, %0d victim compares",
             checks, lookups, updates, admissions, victim_compares);
    $display("tb_sketch: %0d agings, %0d deferred, %0d sweep writes dropped, %0d resets", flips,
             deferrals, drops_seen, resets);
    $display("tb_sketch: %0d misses whose tenant aged while they waited for the victim",
             waiting_halved);
    if (errors != 0) $fatal(1, "tb_sketch: FAIL with %0d errors", errors);
    if ((admissions < 5000) || (victim_compares < 2000) || (flips < 100) || (drops_seen == 0) ||
        (deferrals == 0)) begin
      $fatal(1, "tb_sketch: not enough traffic exercised");
    end
    $display("tb_sketch: PASS");
    $finish;
  end

endmodule
