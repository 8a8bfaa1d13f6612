// Random traffic with errors, maintenance, reprogramming and reset

module tb_stress;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  typedef struct {
    int               table_id;
    int               owner;
    format_e          format;
    logic [AddrW-1:0] base;
    longint unsigned  rows;
    row_t             hot[16];
  } stress_table_t;

  // Configuration of the current reset epoch
  stress_table_t tables[$];
  int            own_tables[MaxTenants][$];
  int            free_table_ids[$];
  int            stalled_tenant;
  int            full_tenant;
  int            update_percent[MaxTenants];
  int            hot_percent[MaxTenants];
  key_t          write_error_keys[$];

  // Run settings
  longint unsigned requests_goal = 50000;
  bit              no_fill_errors;
  bit              no_write_errors;
  bit              no_poison_full;
  bit              no_error_count;
  bit              wb_minimum_zero;
  bit              caps_above_pool;
  bit              stop_background;
  bit              stop_generate;
  int              background_running;
  process          workers[$];

  // Progress and checks
  longint unsigned commands_done[3];
  longint unsigned clears_done;
  longint unsigned reprograms_done;
  longint unsigned resets_done;
  longint unsigned stall_stretches;
  longint unsigned ar_of_tenant[MaxTenants];
  longint unsigned aw_total;
  longint unsigned write_errors;
  longint unsigned fill_errors;
  longint unsigned epoch_write_errors;
  longint unsigned accepted_at_start;

  function automatic key_t key_of(input int table_id, input row_t row);
    key_t key;
    key.table_id = table_t'(table_id);
    key.row = row;
    return key;
  endfunction

  function automatic longint unsigned accepted_total();
    longint unsigned total;
    total = 0;
    for (int tenant = 0; tenant < MaxTenants; tenant++) total += host_requests[tenant];
    return total;
  endfunction

  function automatic bit is_write_error(input int table_id, input row_t row);
    foreach (write_error_keys[index]) if (write_error_keys[index] == key_of(table_id, row)) return 1'b1;
    return 1'b0;
  endfunction

  // Tenant whose table holds an address, or -1
  function automatic int owner_of(input logic [AddrW-1:0] addr);
    foreach (tables[index]) begin
      logic [AddrW-1:0] offset;
      offset = addr - tables[index].base;
      if (longint'(offset) < longint'(tables[index].rows) * 256) return tables[index].owner;
    end
    return -1;
  endfunction

  // Count fills per owner and write-backs, for the counter checks. In a
  // shared build the harness may run another test, whose addresses this test
  // does not own.
  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.test_name == "tb_stress") begin
      if (tb.arvalid && tb.arready) begin
        int owner;
        owner = owner_of(tb.araddr);
        if (owner < 0) fail($sformatf("tb_stress: AR to %h outside every table", tb.araddr));
        else ar_of_tenant[owner]++;
      end
      if (tb.awvalid && tb.awready) aw_total++;
      if (tb.Training && tb.bvalid && tb.bready && tb.bresp != AXI_OKAY) begin
        write_errors++;
        epoch_write_errors++;
      end
      if (tb.rvalid && tb.rready && tb.rresp != AXI_OKAY) fill_errors++;
    end
  end

  // Stop the run when responses are owed and none arrives for 300,000 cycles, so that a hang
  // fails in minutes rather than at the cycle watchdog
  initial begin
    longint unsigned last_answered, last_change;
    last_change = 0;
    forever begin
      longint unsigned answered;
      repeat (1000) @(posedge tb.clk);
      if (ref_model == null || tb.test_name != "tb_stress") continue;
      answered = 0;
      foreach (ref_model.answered[opcode, status]) answered += ref_model.answered[opcode][status];
      if (answered != last_answered || ref_model.outstanding_all() == 0) begin
        last_answered = answered;
        last_change = cycle;
      end else if (cycle - last_change >= 300_000) begin
        fail($sformatf("tb_stress: no response for 300,000 cycles, %0d outstanding", ref_model.outstanding_all()));
        for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
          $display("tb_stress: tenant %0d has %0d responses outstanding, %0d queued in its host", tenant,
                   ref_model.outstanding(tenant), host_queue[tenant].size());
        end
        tb.finish();
      end
    end
  end

  // Random way mask: one way, two ways, any nonzero mask or all ways
  function automatic logic [15:0] random_mask(input int kind);
    logic [15:0] mask;
    case (kind)
      0: mask = 16'h1 << $urandom_range(0, 15);
      1: mask = (16'h1 << $urandom_range(0, 15)) | (16'h1 << $urandom_range(0, 15));
      2: mask = 16'($urandom());
      default: mask = 16'hFFFF;
    endcase
    if (mask == '0) mask = 16'h1 << $urandom_range(0, 15);
    return mask;
  endfunction

  // Minimum and cap of a pool: minimums from floor up sum to at most the pool, caps from 1 to
  // the pool, or to 255 with caps_above_pool
  function automatic logic [31:0] random_quota(input int pool, input int tenants, input int floor = 0);
    int minimum, cap;
    minimum = $urandom_range(floor, pool / tenants);
    if ($urandom_range(0, 3) == 0) cap = $urandom_range(minimum > 1 ? minimum : 1, pool / 4 > 1 ? pool / 4 : 1);
    else cap = $urandom_range(pool / 4 > minimum ? pool / 4 : minimum, pool);
    if (cap < minimum) cap = minimum;
    if (cap < 1) cap = 1;

    // Take a cap above the pool now and then, which binds nothing
    if (caps_above_pool && $urandom_range(0, 7) == 0) cap = $urandom_range(pool + 1, 255);
    return {16'h0, 8'(cap), 8'(minimum)};
  endfunction

  // Tables, tenant settings and error rows of one reset epoch
  task automatic configure(input bit wrap, input bit over_share);
    int ids[$];
    int share;
    stress_table_t entry;
    tables.delete();
    write_error_keys.delete();
    free_table_ids.delete();
    for (int tenant = 0; tenant < MaxTenants; tenant++) own_tables[tenant].delete();
    for (int id = 0; id < NumTables; id++) ids.push_back(id);
    ids.shuffle();

    // Two or three tables a tenant, some rows placed past the top of the address space
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      int count;
      count = $urandom_range(2, 3);
      for (int index = 0; index < count; index++) begin
        entry.table_id = ids.pop_front();
        entry.owner = tenant;
        entry.format = format_e'($urandom_range(0, 1));
        entry.rows = $urandom_range(1500, 12000);
        entry.base = 40'h20_0000_0000 + AddrW'(entry.table_id) * 40'h0_0100_0000 +
                     (AddrW'($urandom_range(0, 12)) << 20) + (AddrW'($urandom_range(0, 255)) << 8);
        if (tenant == 0 && index == 0 && wrap) begin
          entry.base = 40'hFF_FFF0_0000;
          entry.rows = $urandom_range(5000, 12000);
          $display("tb_stress: table %0d wraps past the top of the address space", entry.table_id);
        end
        foreach (entry.hot[row]) entry.hot[row] = row_t'($urandom_range(0, int'(entry.rows) - 1));
        own_tables[tenant].push_back(tables.size());
        tables.push_back(entry);
        tb.u_apb.set_table(entry.table_id, 1'b1, entry.format, tenant, entry.base, entry.rows);
      end
    end
    free_table_ids = ids;
    $display("tb_stress: %0d tables over %0d tenants", tables.size(), tb.NumTenants);

    // Tenant registers, with at least two tenants on one or two ways
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      int sketch_slot, sketch_log2, sketch_base, aging, weight;
      logic [15:0] mask;
      logic [31:0] mshr_quota, rsp_quota, wb_quota;
      mask = random_mask(tenant < 2 ? tenant : $urandom_range(0, 3));
      weight = $urandom_range(0, 15);
      mshr_quota = random_quota(tb.NumMshrs, tb.NumTenants);
      rsp_quota = random_quota(tb.NumRespRows, tb.NumTenants);
      wb_quota = random_quota(NumWbEntries, tb.NumTenants, tb.Training && !wb_minimum_zero ? 1 : 0);
      tb.u_apb.set_way_mask(tenant, mask);
      tb.u_apb.set_weight(tenant, weight);
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantMshrQuota), mshr_quota);
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantRspQuota), rsp_quota);
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantWbQuota), wb_quota);
      sketch_slot = 1024 / tb.NumTenants;
      sketch_log2 = $urandom_range(0, $clog2(sketch_slot));
      sketch_base = tenant * sketch_slot + $urandom_range(0, sketch_slot - (1 << sketch_log2));
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantSketch), {12'h0, 4'(sketch_log2), 6'h0, 10'(sketch_base)});
      aging = $urandom_range(0, 7) == 0 ? 0 : $urandom_range(8, 1500);
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantAging), 32'(aging));
      update_percent[tenant] = tb.Training ? $urandom_range(10, 60) : 0;
      hot_percent[tenant] = $urandom_range(10, 40);
      $display("tb_stress: tenant %0d mask %h weight %0d quotas (minimum, cap) MSHR %0d %0d response %0d %0d write-back %0d %0d",
               tenant, mask, weight, mshr_quota[7:0], mshr_quota[15:8], rsp_quota[7:0], rsp_quota[15:8],
               wb_quota[7:0], wb_quota[15:8]);
      $display("tb_stress: tenant %0d sketch base %0d log2 %0d aging %0d updates %0d%%", tenant, sketch_base,
               sketch_log2, aging, update_percent[tenant]);
    end

    // Fill errors on ranges and single rows, every fill of them fails
    tb.u_mem.clear_errors();
    for (int index = 0; index < (no_fill_errors ? 0 : 6); index++) begin
      stress_table_t target;
      row_t first;
      int length;
      logic [1:0] resp;
      target = tables[$urandom_range(0, tables.size() - 1)];
      first = index < 3 ? row_t'($urandom_range(0, int'(target.rows) - 9)) : target.hot[$urandom_range(0, 15)];
      length = index < 3 ? $urandom_range(4, 8) : 1;
      resp = $urandom_range(0, 1) ? AXI_SLVERR : AXI_DECERR;
      for (int row = 0; row < length; row++) begin
        logic [AddrW-1:0] addr;
        addr = target.base + (AddrW'(first + row_t'(row)) << 8);
        tb.u_mem.add_error_range(addr, addr + 255, resp, 1'b0);
        ref_model.poison_key(key_of(target.table_id, first + row_t'(row)), 1'b1);
      end
    end

    // Write errors on hot rows of some tenants, within each tenant's share of the poison store
    // but for one tenant, whose tables with failing rows can then be poisoned whole
    share = tb.Layout ? 4 : 2;
    full_tenant = over_share && tb.Training ? $urandom_range(0, tb.NumTenants - 1) : -1;
    if (tb.Training && !no_write_errors) begin
      for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
        int count;
        if (tenant != full_tenant && $urandom_range(0, 1)) continue;
        count = tenant == full_tenant ? share + 2 : $urandom_range(1, share);
        for (int index = 0; index < count; index++) begin
          stress_table_t target;
          row_t row;
          logic [AddrW-1:0] addr;
          target = tables[own_tables[tenant][$urandom_range(0, own_tables[tenant].size() - 1)]];
          row = target.hot[$urandom_range(0, 15)];
          addr = target.base + (AddrW'(row) << 8);
          if (ref_model.poison_keys.exists(longint'(key_of(target.table_id, row))) ||
              is_write_error(target.table_id, row)) continue;
          tb.u_mem.add_error_range(addr, addr + 255, $urandom_range(0, 1) ? AXI_SLVERR : AXI_DECERR, 1'b1);
          ref_model.uncertain_key(key_of(target.table_id, row));
          if (tenant == full_tenant) ref_model.uncertain_table(target.table_id);
          write_error_keys.push_back(key_of(target.table_id, row));
        end
      end
    end
    $display("tb_stress: %0d fill error rows, %0d write error rows", ref_model.poison_keys.num(),
             write_error_keys.size());
    if (full_tenant >= 0) begin
      $display("tb_stress: tenant %0d has more failing rows than its share of the poison store, %0d tables can be poisoned whole",
               full_tenant, ref_model.uncertain_tables.num());
    end

    // Memory and host behaviour
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 400;
    tb.u_mem.interleave = 1'b1;
    randomize_readiness();
    stalled_tenant = $urandom_range(0, tb.NumTenants - 1);
    for (int tenant = 0; tenant < MaxTenants; tenant++) begin
      host_payload_delay[tenant] = $urandom_range(0, 2) == 0 ? $urandom_range(20, 300) : 0;
      host_payload_early[tenant] = $urandom_range(0, 2) == 0;
    end
    $display("tb_stress: tenant %0d stops granting response credits at times", stalled_tenant);
  endtask

  // Readiness of the hosts and of the memory
  function automatic void randomize_readiness();
    for (int tenant = 0; tenant < MaxTenants; tenant++) begin
      host_cfg[tenant].request_percent = $urandom_range(30, 100);
      host_cfg[tenant].payload_percent = $urandom_range(20, 100);
      host_cfg[tenant].credit_percent = $urandom_range(5, 80);
      host_cfg[tenant].credit_limit = $urandom_range(1, 12);
    end
    tb.u_port.ready_percent = $urandom_range(30, 100);
    tb.u_mem.ar_ready_percent = $urandom_range(20, 100);
    tb.u_mem.aw_ready_percent = $urandom_range(20, 100);
    tb.u_mem.w_ready_percent = $urandom_range(20, 100);
  endfunction

  // One random request of a tenant, about 1.5 percent of them answered DECERR
  function automatic host_item_t random_request(input int tenant);
    host_item_t item;
    stress_table_t target;
    int pick;
    target = tables[own_tables[tenant][$urandom_range(0, own_tables[tenant].size() - 1)]];
    item.table_id = table_t'(target.table_id);
    if ($urandom_range(1, 100) <= hot_percent[tenant]) item.row = target.hot[$urandom_range(0, 15)];
    else item.row = row_t'($urandom_range(0, int'(target.rows) - 1));
    pick = $urandom_range(1, 1000);
    if (pick <= 5) begin
      item.row = $urandom_range(0, 3) == 0 ? '1 : row_t'(target.rows + longint'($urandom_range(0, 300)));
    end else if (pick <= 10) begin
      stress_table_t other;
      other = tables[$urandom_range(0, tables.size() - 1)];
      if (other.owner != tenant) begin
        item.table_id = table_t'(other.table_id);
        item.row = row_t'($urandom_range(0, int'(other.rows) - 1));
      end else begin
        item.row = row_t'(target.rows);
      end
    end else if (pick <= 15 && free_table_ids.size() > 0) begin
      item.table_id = table_t'(free_table_ids[$urandom_range(0, free_table_ids.size() - 1)]);
    end
    item.opcode = $urandom_range(1, 100) <= update_percent[tenant] ? OP_UPDATE : OP_LOOKUP;
    item.payload = item.opcode == OP_UPDATE ? random_payload($urandom_range(0, 15) == 0) : '0;
    item.gap = $urandom_range(0, 15) == 0 ? $urandom_range(1, 40) : 0;
    return item;
  endfunction

  // Keep every tenant's host fed until the goal of accepted requests is reached
  task automatic feed_hosts(input longint unsigned goal);
    longint unsigned start, next_report;
    start = accepted_total();
    next_report = start + 5000;
    while (accepted_total() - start < goal && !stop_generate) begin
      for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
        while (host_queue[tenant].size() < 8) host_queue[tenant].push_back(random_request(tenant));
      end
      @(posedge tb.clk);
      if (accepted_total() >= next_report) begin
        next_report += 5000;
        $display("tb_stress: cycle %0d, %0d requests accepted, %0d outstanding, commands %0d/%0d/%0d, clears %0d",
                 cycle, accepted_total() - accepted_at_start, ref_model.outstanding_all(),
                 commands_done[0], commands_done[1], commands_done[2], clears_done);
      end
    end
  endtask

  // Wait some cycles, or less when the background is told to stop
  task automatic pause(input int cycles);
    for (int index = 0; index < cycles && !stop_background; index++) @(posedge tb.clk);
  endtask

  // Wait until a maintenance place is free
  task automatic wait_place(input int place);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      tb.u_apb.read(RegMaintStatus, status);
    end while (status[place] && cycle - start < 2_000_000);
    if (status[place]) fail($sformatf("tb_stress: maintenance place %0d busy for 2,000,000 cycles", place));
  endtask

  // Flush, invalidate or poison clear at random, each checked against the model when it
  // completes. Two workers run, so commands of different places overlap.
  semaphore        maint_lock = new(1);
  longint unsigned clear_done_cycle[MaintPlaces];
  longint unsigned refusals;

  task automatic maintenance_worker();
    while (!stop_background) begin
      maint_op_e op;
      maint_scope_e scope;
      int kind, table_id, tenant, place;
      bit clear, issued;
      logic [31:0] command, status, unused;
      logic error;
      string what;
      bzt_ref_snapshot snap;

      pause($urandom_range(2000, 12000));
      if (stop_background) break;
      kind = $urandom_range(0, 9);
      clear = kind >= 7;
      table_id = tables[$urandom_range(0, tables.size() - 1)].table_id;
      if (clear && write_error_keys.size() > 0 && $urandom_range(0, 1)) begin
        table_id = int'(write_error_keys[$urandom_range(0, write_error_keys.size() - 1)].table_id);
      end
      tenant = $urandom_range(0, tb.NumTenants - 1);
      op = clear || $urandom_range(0, 4) < 2 ? MAINT_INVALIDATE : MAINT_FLUSH;
      scope = kind == 9 ? SCOPE_ALL : clear ? SCOPE_TABLE : maint_scope_e'($urandom_range(0, 2));
      place = scope == SCOPE_ALL ? MaintPlaceAll : scope == SCOPE_TENANT ? tenant : ref_model.desc[table_id].owner;
      what = clear ? $sformatf("poison clear of %s", scope == SCOPE_ALL ? "every table" :
                               $sformatf("table %0d", table_id)) :
             $sformatf("%s of %s", op == MAINT_FLUSH ? "flush" : "invalidate",
                       scope == SCOPE_ALL ? "everything" : scope == SCOPE_TENANT ?
                       $sformatf("tenant %0d", tenant) : $sformatf("table %0d", table_id));
      command = clear ? {23'h0, scope == SCOPE_ALL, 2'b00, 6'(table_id)} :
                {13'h0, 3'(tenant), 2'b00, 6'(table_id), 4'h0, scope, op};

      // Write the command once its place is free. A refusal is accepted only while another
      // command is busy, or just after a poison clear of the same place, whose place stays
      // taken until its poison is lifted.
      issued = 1'b0;
      while (!issued && !stop_background) begin
        maint_lock.get(1);
        tb.u_apb.read(RegMaintStatus, status);
        if (status[place]) begin
          maint_lock.put(1);
          pause(200);
          continue;
        end
        snap = ref_model.begin_snapshot(what, scope, table_id, tenant);
        ref_model.maint_window(1'b1, scope, table_id, tenant);
        tb.u_apb.transfer(1'b1, clear ? RegPoisonClear : RegMaintCmd, command, 4'hF, unused, error);
        maint_lock.put(1);
        if (!error) begin
          issued = 1'b1;
        end else begin
          ref_model.cancel_snapshot(snap);
          ref_model.maint_window(1'b0, scope, table_id, tenant);
          refusals++;
          if ((status[8:0] & ~(9'h1 << place)) == '0 && cycle - clear_done_cycle[place] > 5000) begin
            fail($sformatf("tb_stress: %s refused with no other command busy (MAINT_STATUS %h)", what, status));
          end
          pause(500);
        end
      end
      if (!issued) break;

      tb.u_apb.wait_done(place, 2_000_000, what);
      ref_model.maint_window(1'b0, scope, table_id, tenant);
      void'(ref_model.end_snapshot(snap));
      if (clear) begin
        clears_done++;
        clear_done_cycle[place] = cycle;
      end else begin
        commands_done[scope]++;
      end
    end
    background_running--;
  endtask

  // Way masks and weights written under traffic
  task automatic reprogram_worker();
    while (!stop_background) begin
      int tenant;
      pause($urandom_range(1000, 8000));
      if (stop_background) break;
      tenant = $urandom_range(0, tb.NumTenants - 1);
      if ($urandom_range(0, 1)) tb.u_apb.set_way_mask(tenant, random_mask($urandom_range(0, 3)));
      else tb.u_apb.set_weight(tenant, $urandom_range(0, 15));
      reprograms_done++;
    end
    background_running--;
  endtask

  // One tenant grants no response credits for long stretches
  task automatic stall_worker();
    int percent;
    percent = host_cfg[stalled_tenant].credit_percent;
    while (!stop_background) begin
      pause($urandom_range(5000, 20000));
      if (stop_background) break;
      host_cfg[stalled_tenant].credit_percent = 0;
      stall_stretches++;
      pause($urandom_range(5000, 40000));
      host_cfg[stalled_tenant].credit_percent = percent;
    end
    host_cfg[stalled_tenant].credit_percent = percent;
    background_running--;
  endtask

  // Host and memory readiness redrawn from time to time
  task automatic readiness_worker();
    while (!stop_background) begin
      int percent;
      pause($urandom_range(3000, 15000));
      if (stop_background) break;
      percent = host_cfg[stalled_tenant].credit_percent;
      randomize_readiness();
      host_cfg[stalled_tenant].credit_percent = percent;
    end
    background_running--;
  endtask

  task automatic start_background();
    stop_background = 1'b0;
    background_running = 5;
    workers.delete();
    fork
      begin
        workers.push_back(process::self());
        maintenance_worker();
      end
      begin
        workers.push_back(process::self());
        maintenance_worker();
      end
      begin
        workers.push_back(process::self());
        reprogram_worker();
      end
      begin
        workers.push_back(process::self());
        stall_worker();
      end
      begin
        workers.push_back(process::self());
        readiness_worker();
      end
    join_none
    #0;
  endtask

  // Let each worker finish what it is doing
  task automatic stop_background_workers();
    longint unsigned start;
    stop_background = 1'b1;
    start = cycle;
    while (background_running > 0 && cycle - start < 4_000_000) @(posedge tb.clk);
    if (background_running > 0) fail("tb_stress: background workers did not stop");
  endtask

  // Traffic with everything running, then drained
  task automatic traffic(input longint unsigned goal, input string what);
    $display("tb_stress: %s, %0d requests", what, goal);
    start_background();
    stop_generate = 1'b0;
    feed_hosts(goal);
    stop_background_workers();
    tb.wait_idle(4_000_000, what);
  endtask

  // Counters against the model's counts since the last reset
  task automatic check_counters(input string what);
    longint unsigned wb_sum;
    wb_sum = 0;
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      logic [31:0] hits, misses, admits, rejects, wb_bytes, decerrs;
      tb.u_apb.read_counter(tenant, CTR_HIT, hits);
      tb.u_apb.read_counter(tenant, CTR_MISS, misses);
      tb.u_apb.read_counter(tenant, CTR_ADMIT, admits);
      tb.u_apb.read_counter(tenant, CTR_REJECT, rejects);
      tb.u_apb.read_counter(tenant, CTR_WB_ROW, wb_bytes);
      tb.u_apb.read_counter(tenant, CTR_DECERR, decerrs);
      $display("tb_stress: %s tenant %0d HITS %0d MISSES %0d ADMITS %0d REJECTS %0d WB_BYTES %0d DECERRS %0d",
               what, tenant, hits, misses, admits, rejects, wb_bytes, decerrs);
      $display("tb_stress: %s tenant %0d model: answered %0d DECERR %0d OKAY keys %0d fills %0d", what, tenant,
               ref_model.count_tagged[tenant], ref_model.count_decerr[tenant],
               ref_model.keys_okay_count(tenant), ar_of_tenant[tenant]);
      if (decerrs != ref_model.count_decerr[tenant]) begin
        fail($sformatf("tb_stress: %s tenant %0d DECERRS %0d, model %0d", what, tenant, decerrs,
                       ref_model.count_decerr[tenant]));
      end
      if (longint'(hits) + longint'(misses) > ref_model.count_tagged[tenant]) begin
        fail($sformatf("tb_stress: %s tenant %0d HITS + MISSES %0d above the %0d requests answered without DECERR",
                       what, tenant, longint'(hits) + longint'(misses), ref_model.count_tagged[tenant]));
      end
      if (longint'(hits) + longint'(misses) < ref_model.keys_okay_count(tenant)) begin
        fail($sformatf("tb_stress: %s tenant %0d HITS + MISSES %0d below the %0d rows answered OKAY", what,
                       tenant, longint'(hits) + longint'(misses), ref_model.keys_okay_count(tenant)));
      end
      if (longint'(misses) < ar_of_tenant[tenant]) begin
        fail($sformatf("tb_stress: %s tenant %0d MISSES %0d below its %0d fills", what, tenant, misses,
                       ar_of_tenant[tenant]));
      end
      if (longint'(admits) + longint'(rejects) != longint'(misses)) begin
        fail($sformatf("tb_stress: %s tenant %0d ADMITS + REJECTS %0d, MISSES %0d", what, tenant,
                       longint'(admits) + longint'(rejects), misses));
      end
      wb_sum += wb_bytes;
    end
    $display("tb_stress: %s WB_BYTES total %0d, AW handshakes %0d", what, wb_sum, aw_total);

    // Each failed fill and each failed write is one error event. A write that finds its owner's
    // share of the poison store full may add a POISON_FULL event.
    if (!no_error_count) begin
      logic [31:0] count, status;
      tb.u_apb.read(RegErrCount, count);
      tb.u_apb.read(RegErrStatus, status);
      $display("tb_stress: %s ERR_COUNT %0d ERR_STATUS %h, %0d failed fills and %0d failed writes", what, count,
               status, fill_errors, epoch_write_errors);
      if (longint'(count) < fill_errors + epoch_write_errors ||
          longint'(count) > fill_errors + epoch_write_errors * (full_tenant >= 0 ? 2 : 1)) begin
        fail($sformatf("tb_stress: %s ERR_COUNT %0d, expected %0d failed fills and %0d failed writes", what, count,
                       fill_errors, epoch_write_errors));
      end
    end
    if (wb_sum != 256 * aw_total) begin
      fail($sformatf("tb_stress: %s WB_BYTES sum %0d, expected 256 x %0d AW handshakes", what, wb_sum,
                     aw_total));
    end
  endtask

  // Reset in mid-traffic: every request, response and dirty row held is lost
  task automatic reset_under_traffic(input longint unsigned goal);
    int delay;
    longint unsigned start;
    start = accepted_total();
    $display("tb_stress: traffic then reset in mid-traffic");
    start_background();
    stop_generate = 1'b0;
    fork
      begin
        workers.push_back(process::self());
        feed_hosts(goal);
      end
    join_none
    #0;
    while (accepted_total() - start < goal / 2) @(posedge tb.clk);
    delay = $urandom_range(0, 5000);
    repeat (delay) @(posedge tb.clk);
    #0.5;
    $display("tb_stress: reset at cycle %0d, %0d responses outstanding, maintenance place busy %0d", cycle,
             ref_model.outstanding_all(), background_running);
    foreach (workers[index]) workers[index].kill();
    workers.delete();
    tb.u_apb.abort();
    maint_lock = new(1);
    for (int tenant = 0; tenant < MaxTenants; tenant++) host_queue[tenant].delete();
    ref_model.reset_all();
    tb.reset_block($urandom_range(2, 10));
    resets_done++;
    start_epoch();

    // Registers read their reset values
    tb.u_apb.read_expect(RegMaintStatus, 32'h0, 32'h0000_01FF);
    tb.u_apb.read_expect(RegMaintDone, 32'h0, 32'hFFFF_FFFF);
    tb.u_apb.read_expect(RegErrStatus, 32'h0, 32'hFFFF_FFFF);
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      tb.u_apb.read_expect(tb.u_apb.tenant_reg(tenant, RegTenantWayMask), 32'h0000_FFFF, 32'hFFFF_FFFF);
      tb.u_apb.read_expect(tb.u_apb.counter_reg(tenant, CTR_HIT), 32'h0, 32'hFFFF_FFFF);
      tb.u_apb.read_expect(tb.u_apb.counter_reg(tenant, CTR_MISS), 32'h0, 32'hFFFF_FFFF);
    end
  endtask

  task automatic start_epoch();
    for (int tenant = 0; tenant < MaxTenants; tenant++) ar_of_tenant[tenant] = 0;
    aw_total = 0;
    fill_errors = 0;
    epoch_write_errors = 0;
    ref_model.reset_counts();
  endtask

  initial begin
    longint unsigned first, second, third;
    if ($value$plusargs("requests=%d", requests_goal)) $display("tb_stress: %0d requests asked for", requests_goal);
    no_fill_errors = $test$plusargs("no_fill_errors");
    no_write_errors = $test$plusargs("no_write_errors");
    no_poison_full = $test$plusargs("no_poison_full");
    no_error_count = $test$plusargs("no_error_count");
    wb_minimum_zero = $test$plusargs("wb_minimum_zero");
    caps_above_pool = $test$plusargs("caps_above_pool");
    tb.start("tb_stress", 60_000_000);
    start_epoch();
    accepted_at_start = accepted_total();
    first = requests_goal * 3 / 10;
    second = requests_goal * 2 / 10;
    third = requests_goal - first - second / 2 + 1000;

    $display("tb_stress: epoch 1");
    configure($urandom_range(0, 1), 1'b0);
    traffic(first, "first traffic");
    tb.flush_and_check(MAINT_FLUSH, "flush after the first traffic");
    check_counters("first epoch");

    reset_under_traffic(second);
    $display("tb_stress: epoch 2");
    configure(1'b1, !no_poison_full);
    traffic(third, "second traffic");
    host_cfg[stalled_tenant].credit_percent = 100;
    tb.flush_and_check(MAINT_FLUSH, "final flush");
    void'(ref_model.check_uncertain("final flush"));
    check_counters("second epoch");

    $display("tb_stress: %0d requests accepted, %0d resets, commands table %0d tenant %0d all %0d, poison clears %0d",
             accepted_total() - accepted_at_start, resets_done, commands_done[SCOPE_TABLE],
             commands_done[SCOPE_TENANT], commands_done[SCOPE_ALL], clears_done);
    $display("tb_stress: %0d reprogrammings, %0d credit stalls, %0d snapshot checks, %0d commands refused",
             reprograms_done, stall_stretches, ref_model.snapshot_checks, refusals);
    $display("tb_stress: %0d writes failed, rows that may answer POISON answered OKAY %0d POISON %0d, %0d read back from HBM",
             write_errors, ref_model.uncertain_answered[0], ref_model.uncertain_answered[1],
             ref_model.uncertain_resets);
    if (accepted_total() - accepted_at_start < requests_goal) begin
      fail($sformatf("tb_stress: %0d requests accepted, fewer than %0d", accepted_total() - accepted_at_start,
                     requests_goal));
    end
    tb.finish();
  end

endmodule
