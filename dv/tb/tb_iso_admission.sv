// Admission decisions predicted from the sketch, and a scan in the hot rows' ways

module tb_iso_admission;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
  import bzt_sketch_ref_pkg::*;

`include "bzt_iso_common.svh"

  typedef enum int {
    OUT_HIT = 0,
    OUT_ADMIT = 1,
    OUT_REJECT = 2
  } outcome_e;

  localparam int AgingTenant = 1;
  localparam int AgingWindow = 10;
  localparam int QuietTenant = 2;
  localparam int BusyTenant = 3;
  localparam int HotSets = 8;
  localparam int HotPasses = 6;

  bzt_sketch_ref sketch;
  key_t          resident[int];
  int            mismatches;

  // Place of one way of one set in the resident table
  function automatic int place(input int set, input int way);
    return set * NumWays + way;
  endfunction

  // Rows of one set whose counters share nothing with each other, nor with the rows to avoid, in the
  // tenant's region
  function automatic void pick_rows(input int tenant, input int table_id, input int set, input int count,
                                    input row_t start, input row_t avoid[$], output row_t rows[$]);
    row_t candidate;
    rows.delete();
    candidate = start;
    while (rows.size() < count) begin
      bit clash;
      candidate = tb.row_in_set(table_id, set, candidate);
      clash = 1'b0;
      foreach (rows[index]) if (!sketch.disjoint(tenant, key_of(table_id, candidate), key_of(table_id, rows[index]))) clash = 1'b1;
      foreach (avoid[index]) if (!sketch.disjoint(tenant, key_of(table_id, candidate), key_of(table_id, avoid[index]))) clash = 1'b1;
      if (!clash) rows.push_back(candidate);
      candidate++;
    end
  endfunction

  // One request alone through a one-way mask: predict, send, wait, and check the counters
  task automatic step(input int tenant, input int table_id, input row_t row, input opcode_e opcode, input int way,
                      input string what, output outcome_e outcome);
    counters_t earlier, later;
    int expected[7];
    int unsigned estimate, victim_estimate;
    key_t key;
    int at;
    key = key_of(table_id, row);
    at = place(tb.set_of(table_id, row), way);
    expected = '{0, 0, 0, 0, -1, -1, 0};
    read_counters(tenant, earlier);

    // Predict the estimate, then the decision against the victim in the one way
    if (opcode == OP_LOOKUP) estimate = sketch.lookup(tenant, key);
    else estimate = sketch.estimate(tenant, key);
    if (resident.exists(at) && resident[at] == key) begin
      outcome = OUT_HIT;
      expected[CTR_HIT] = 1;
    end else begin
      expected[CTR_MISS] = 1;
      if (!resident.exists(at)) begin
        outcome = OUT_ADMIT;
      end else begin
        victim_estimate = sketch.estimate(int'(ref_model.desc[resident[at].table_id].owner), resident[at]);
        outcome = estimate > victim_estimate ? OUT_ADMIT : OUT_REJECT;
      end
      if (outcome == OUT_ADMIT) begin
        expected[CTR_ADMIT] = 1;
        resident[at] = key;
      end else begin
        expected[CTR_REJECT] = 1;
      end
    end

    if (opcode == OP_LOOKUP) tb.lookup(tenant, table_id, row);
    else tb.update(tenant, table_id, row, random_payload(1'b0));
    wait_tenant(tenant, 20000, what);

    // Let the retirement and any write-back finish before the next decision
    repeat (opcode == OP_UPDATE ? 700 : 64) @(posedge tb.clk);
    read_counters(tenant, later);
    check_counters(what, tenant, earlier, later, expected);
  endtask

  // Run a directed sequence and compare each outcome with the one intended when it was written
  task automatic sequence_check(input string what, input int tenant, input int table_id, input row_t rows[$],
                                input opcode_e opcodes[$], input int ways[$], input outcome_e intended[$]);
    foreach (rows[index]) begin
      outcome_e outcome;
      string name;
      name = $sformatf("%s step %0d (%s row %0d)", what, index, opcodes[index] == OP_LOOKUP ? "lookup" : "update",
                       rows[index]);
      step(tenant, table_id, rows[index], opcodes[index], ways[index], name, outcome);
      $display("%s: %s, estimate %0d, %s", tb.test_name, name, sketch.estimate(tenant, key_of(table_id, rows[index])),
               outcome.name());
      if (outcome != intended[index]) begin
        mismatches++;
        fail($sformatf("%s: %s predicted %s against the intended %s; the rows share counters", tb.test_name, name,
                       outcome.name(), intended[index].name()));
      end
    end
  endtask

  task automatic set_region(input int tenant, input int base, input int log2);
    tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantSketch), (32'(log2) << 16) | 32'(base));
    sketch.set_region(tenant, base, log2);
  endtask

  initial begin
    row_t rows[$], picked[$], second[$], hot[$], scan[$], no_rows[$];
    opcode_e opcodes[$];
    int ways[$];
    outcome_e intended[$];
    int set_a, set_b, set_b2, set_c, set_quiet, set_busy;
    counters_t earlier, later;
    int expected[7];
    longint unsigned hot_hits[2];
    int scan_rows;
    bit scan_used[row_t];

    tb.start("tb_iso_admission", 3_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 20);
    tb.u_mem.write_latency_min = 100;
    tb.u_mem.write_latency_max = 100;
    sketch = new(Tenants);

    // Regions of their own, two of them a single word wide and side by side
    set_region(0, 0, 7);
    set_region(AgingTenant, 128, 7);
    set_region(QuietTenant, 300, 0);
    set_region(BusyTenant, 301, 0);
    tb.u_apb.write(tb.u_apb.tenant_reg(AgingTenant, RegTenantAging), AgingWindow);
    sketch.set_window(AgingTenant, AgingWindow);
    for (int tenant = 0; tenant < 4; tenant++) tb.u_apb.set_way_mask(tenant, 16'h0001);

    // Wait for the sketch clear after reset
    repeat (5000) @(posedge tb.clk);

    set_a = 3;
    set_b = 5;
    set_b2 = 6;
    set_c = 7;
    set_quiet = 9;
    set_busy = 11;

    $display("tb_iso_admission: frequency against the victim, and updates that do not count");
    pick_rows(0, 0, set_a, 3, 0, no_rows, picked);
    rows = '{picked[0], picked[0], picked[1], picked[1], picked[1], picked[2], picked[2], picked[2], picked[2],
             picked[2], picked[0], picked[1]};
    opcodes = '{OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_UPDATE, OP_UPDATE, OP_UPDATE, OP_UPDATE,
                OP_LOOKUP, OP_LOOKUP, OP_LOOKUP};
    ways = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    intended = '{OUT_ADMIT, OUT_HIT, OUT_REJECT, OUT_REJECT, OUT_ADMIT, OUT_REJECT, OUT_REJECT, OUT_REJECT,
                 OUT_REJECT, OUT_REJECT, OUT_REJECT, OUT_HIT};
    sequence_check("frequency", 0, 0, rows, opcodes, ways, intended);

    $display("tb_iso_admission: aging window of %0d lookups", AgingWindow);
    pick_rows(AgingTenant, AgingTenant, set_b, 2, 0, no_rows, picked);
    pick_rows(AgingTenant, AgingTenant, set_b2, 1, 0, picked, rows);
    picked.push_back(rows[0]);
    rows = '{picked[0], picked[0], picked[0], picked[0], picked[0], picked[1], picked[1], picked[1], picked[1],
             picked[2], picked[1], picked[0]};
    opcodes = '{OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP,
                OP_LOOKUP, OP_LOOKUP, OP_LOOKUP};
    intended = '{OUT_ADMIT, OUT_HIT, OUT_HIT, OUT_HIT, OUT_HIT, OUT_REJECT, OUT_REJECT, OUT_REJECT, OUT_REJECT,
                 OUT_ADMIT, OUT_ADMIT, OUT_REJECT};
    sequence_check("aging", AgingTenant, AgingTenant, rows, opcodes, ways, intended);
    if (sketch.halvings[AgingTenant] != 1) fail("tb_iso_admission: the aging sequence did not complete one window");

    // Complete the second window on a miss whose estimate and its victim's are both 3, so 1 and 1 after
    // the halving. The miss must be rejected, as it would be without aging.
    $display("tb_iso_admission: second window completed by a miss that ties with its victim after the halving");
    pick_rows(AgingTenant, AgingTenant, set_c, 2, 0, picked, second);
    rows = '{second[0], second[0], second[0], second[1], picked[2], picked[2], second[1], second[1], second[1],
             second[0]};
    opcodes = '{OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP, OP_LOOKUP,
                OP_LOOKUP};
    intended = '{OUT_ADMIT, OUT_HIT, OUT_HIT, OUT_REJECT, OUT_HIT, OUT_HIT, OUT_REJECT, OUT_REJECT, OUT_ADMIT,
                 OUT_REJECT};
    sequence_check("aging at the window end", AgingTenant, AgingTenant, rows, opcodes, ways, intended);
    if (sketch.halvings[AgingTenant] != 2) fail("tb_iso_admission: the second aging sequence did not complete a window");

    $display("tb_iso_admission: one tenant's lookups leave another's estimates alone");
    pick_rows(QuietTenant, QuietTenant, set_quiet, 2, 0, no_rows, picked);
    rows = '{picked[0], picked[1]};
    opcodes = '{OP_LOOKUP, OP_LOOKUP};
    intended = '{OUT_ADMIT, OUT_REJECT};
    sequence_check("quiet tenant", QuietTenant, QuietTenant, rows, opcodes, ways, intended);
    pick_rows(BusyTenant, BusyTenant, set_busy, 1, 0, no_rows, rows);
    for (int index = 0; index < 11; index++) rows.push_back(tb.row_in_set(BusyTenant, set_busy, rows[index] + 1));
    for (int index = 0; index < 120; index++) begin
      outcome_e outcome;
      step(BusyTenant, BusyTenant, rows[$urandom_range(0, rows.size() - 1)], OP_LOOKUP, 0,
           $sformatf("busy tenant lookup %0d", index), outcome);
    end
    rows = '{picked[1]};
    opcodes = '{OP_LOOKUP};
    intended = '{OUT_ADMIT};
    sequence_check("quiet tenant after the busy one", QuietTenant, QuietTenant, rows, opcodes, ways, intended);

    $display("tb_iso_admission: hot rows in two ways of %0d sets, then a one-touch scan in the same ways", HotSets);
    tb.u_apb.set_way_mask(0, 16'h0006);
    hot.delete();
    for (int set = 0; set < HotSets; set++) begin
      pick_rows(0, 0, 16 + set, 2, 4096, no_rows, picked);
      foreach (picked[index]) hot.push_back(picked[index]);
    end

    // Warm the hot rows one at a time so that each takes a free way
    foreach (hot[index]) begin
      outcome_e outcome;
      step(0, 0, hot[index], OP_LOOKUP, 1 + index % 2, $sformatf("hot row %0d first lookup", index), outcome);
      if (outcome != OUT_ADMIT) fail($sformatf("tb_iso_admission: hot row %0d predicted %s", index, outcome.name()));
    end
    for (int pass = 0; pass < 3; pass++) foreach (hot[index]) void'(sketch.lookup(0, key_of(0, hot[index])));
    for (int pass = 0; pass < 3; pass++) foreach (hot[index]) tb.lookup(0, 0, hot[index]);
    wait_tenant(0, 50000, "hot warm-up");

    // Hot rows alone, then the same passes with a scan row after every hot lookup
    for (int phase = 0; phase < 2; phase++) begin
      read_counters(0, earlier);
      scan_rows = 0;
      for (int pass = 0; pass < HotPasses; pass++) begin
        foreach (hot[index]) begin
          tb.lookup(0, 0, hot[index]);
          void'(sketch.lookup(0, key_of(0, hot[index])));
          if (phase == 1) begin
            row_t candidate;
            int set;
            int unsigned lowest;
            set = 16 + index / 2;
            lowest = sketch.estimate(0, key_of(0, hot[index - index % 2]));
            if (sketch.estimate(0, key_of(0, hot[index - index % 2 + 1])) < lowest) begin
              lowest = sketch.estimate(0, key_of(0, hot[index - index % 2 + 1]));
            end

            // Take a fresh row of the set whose estimate cannot beat either hot row
            candidate = tb.row_in_set(0, set, row_t'(100000 + $urandom_range(0, 1 << 18)));
            while (sketch.estimate(0, key_of(0, candidate)) + 1 >= lowest || scan_used.exists(candidate)) begin
              candidate = tb.row_in_set(0, set, candidate + 1);
            end
            void'(sketch.lookup(0, key_of(0, candidate)));
            tb.lookup(0, 0, candidate);
            scan.push_back(candidate);
            scan_used[candidate] = 1'b1;
            scan_rows++;
          end
        end
      end
      wait_tenant(0, 200000, phase == 0 ? "hot rows alone" : "hot rows with the scan");
      repeat (64) @(posedge tb.clk);
      read_counters(0, later);
      hot_hits[phase] = later[CTR_HIT] - earlier[CTR_HIT];
      expected = '{HotPasses * hot.size(), scan_rows, 0, scan_rows, -1, -1, 0};
      check_counters(phase == 0 ? "hot rows alone" : "hot rows with the scan", 0, earlier, later, expected);
      $display("tb_iso_admission: %s, %0d hot lookups, %0d hits, %0d scan rows, %0d rejected",
               phase == 0 ? "hot rows alone" : "hot rows with the scan", HotPasses * hot.size(), hot_hits[phase],
               scan_rows, later[CTR_REJECT] - earlier[CTR_REJECT]);
    end
    $display("MEASURE scan_hot_hit_rate_alone=%0.4f", real'(hot_hits[0]) / real'(HotPasses * hot.size()));
    $display("MEASURE scan_hot_hit_rate_with_scan=%0.4f", real'(hot_hits[1]) / real'(HotPasses * hot.size()));

    tb.flush_and_check(MAINT_FLUSH, "flush after the admission sequences");
    tb.wait_idle(100000, "drain");
    tb.finish();
  end

endmodule
