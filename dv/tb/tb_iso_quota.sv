// MSHR, response-row and write-back quotas against a flooding tenant

module tb_iso_quota;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_iso_common.svh"

  localparam int Flood = 0;
  localparam int Quiet = 1;
  localparam int QuietLookups = 24;
  localparam int QuietGap = 300;
  localparam int MemoryLatency = 400;

  bit   flooding;
  int   quiet_gap = QuietGap;
  row_t flood_next = 0;
  row_t quiet_next = 0;

  // Keep the flooding tenant's queue full of rows it has never used
  always @(posedge tb.clk) begin
    if (flooding && host_queue[Flood].size() < 32) begin
      tb.lookup(Flood, Flood, flood_next);
      flood_next++;
    end
  end

  // Quiet tenant's lookups of fresh rows at a low rate
  task automatic quiet_lookups(input string what);
    for (int index = 0; index < QuietLookups; index++) begin
      tb.lookup(Quiet, Quiet, quiet_next, quiet_gap);
      quiet_next++;
    end
    wait_tenant(Quiet, 200000, what);
  endtask

  task automatic stop_flood(input string what);
    flooding = 1'b0;
    wait_tenant(Flood, 200000, what);
  endtask

  initial begin
    int mshrs, rows, default_min, flood_min, flood_cap, quiet_min, quiet_cap, pool_limit;
    int flood_rsp_cap, flood_wb_cap, quiet_wb_min;
    longint unsigned alone_largest, bound, reads_before, reads_during;
    real alone_mean;
    int count;
    logic [31:0] misses_before, misses_after, hits_before, hits_after;
    row_t quiet_rows[$];

    tb.start("tb_iso_quota", 4_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 20);
    tb.u_mem.read_latency_min = MemoryLatency;
    tb.u_mem.read_latency_max = MemoryLatency;
    tb.u_mem.ar_ready_percent = 100;

    // Space the quiet lookups out by the memory's deferral too, so that they stay within the minimums
    if (tb.u_mem.r_defer_percent > 0) quiet_gap = QuietGap + tb.u_mem.r_defer_max;
    mshrs = tb.NumMshrs;
    rows = tb.NumRespRows;
    default_min = mshrs / (2 * Tenants);
    flood_min = mshrs / 16;
    flood_cap = 3 * mshrs / 8;
    quiet_min = mshrs / 8;
    quiet_cap = mshrs / 4;
    set_quota(Flood, RegTenantMshrQuota, flood_min, flood_cap);
    set_quota(Quiet, RegTenantMshrQuota, quiet_min, quiet_cap);
    $display("tb_iso_quota: flooding tenant MSHRs minimum %0d cap %0d, quiet tenant minimum %0d cap %0d",
             flood_min, flood_cap, quiet_min, quiet_cap);

    $display("tb_iso_quota: quiet tenant alone, %0d lookups %0d cycles apart", QuietLookups, quiet_gap);
    monitor.clear_samples();
    quiet_lookups("quiet tenant alone");
    monitor.miss_figures(Quiet, alone_largest, alone_mean, count);
    $display("tb_iso_quota: alone, %0d misses, latency less memory time mean %0.1f largest %0d", count,
             alone_mean, alone_largest);
    $display("MEASURE quota_quiet_alone_largest=%0d", alone_largest);

    // Give the flood no way, so that its misses are never placed and it has no operation in the data array
    $display("tb_iso_quota: flooding tenant at its MSHR cap, with an empty way mask");
    tb.u_apb.set_way_mask(Flood, 16'h0000);
    flooding = 1'b1;
    repeat (4 * MemoryLatency) @(posedge tb.clk);
    monitor.clear_samples();
    quiet_lookups("quiet tenant against the flood");
    bound = interference_bound(1, 1, flood_cap, 1'b0);
    check_latency("against the flood at its cap", "quota_quiet_cap_largest", Quiet, alone_largest, bound);
    check_minimums("against the flood at its cap", Quiet, quiet_min, rows / (2 * Tenants));
    $display("MEASURE quota_flood_reads_largest=%0d cap=%0d", monitor.ar_outstanding_max[Flood], flood_cap);
    if (monitor.ar_outstanding_max[Flood] > flood_cap) begin
      fail($sformatf("tb_iso_quota: flooding tenant had %0d reads outstanding, cap %0d",
                     monitor.ar_outstanding_max[Flood], flood_cap));
    end
    if (monitor.ar_outstanding_max[Flood] < flood_cap) begin
      fail($sformatf("tb_iso_quota: flooding tenant reached only %0d reads outstanding, cap %0d",
                     monitor.ar_outstanding_max[Flood], flood_cap));
    end
    stop_flood("flood at its cap");

    // A cap of the whole pool leaves the flood every MSHR not owed to another minimum
    pool_limit = mshrs - quiet_min - (Tenants - 2) * default_min;
    $display("tb_iso_quota: flooding tenant with a cap of the pool, limited to %0d by the others' minimums",
             pool_limit);
    set_quota(Flood, RegTenantMshrQuota, flood_min, mshrs);
    flooding = 1'b1;
    repeat (4 * MemoryLatency) @(posedge tb.clk);
    monitor.clear_samples();
    quiet_lookups("quiet tenant against the flood at the pool");
    bound = interference_bound(1, 1, pool_limit, 1'b0);
    check_latency("against the flood at the pool", "quota_quiet_pool_largest", Quiet, alone_largest, bound);
    check_minimums("against the flood at the pool", Quiet, quiet_min, rows / (2 * Tenants));
    $display("MEASURE quota_pool_reads_largest=%0d limit=%0d", monitor.ar_outstanding_max[Flood], pool_limit);
    if (monitor.ar_outstanding_max[Flood] > pool_limit) begin
      fail($sformatf("tb_iso_quota: flooding tenant had %0d reads outstanding, %0d not owed to minimums",
                     monitor.ar_outstanding_max[Flood], pool_limit));
    end
    if (monitor.ar_outstanding_max[Flood] < pool_limit) begin
      fail($sformatf("tb_iso_quota: flooding tenant reached only %0d reads outstanding of %0d",
                     monitor.ar_outstanding_max[Flood], pool_limit));
    end
    stop_flood("flood at the pool");
    set_quota(Flood, RegTenantMshrQuota, flood_min, flood_cap);

    // Without response credits the flood fills its response rows and stops
    flood_rsp_cap = rows / 4;
    $display("tb_iso_quota: flooding tenant without response credits, response cap %0d", flood_rsp_cap);
    set_quota(Flood, RegTenantRspQuota, rows / 16, flood_rsp_cap);
    host_cfg[Flood].credit_percent = 0;
    flooding = 1'b1;
    repeat (4 * MemoryLatency) @(posedge tb.clk);
    monitor.clear_samples();
    monitor.rready_low_cycles = 0;
    quiet_lookups("quiet tenant against the flood without credits");
    bound = interference_bound(1, 1, flood_cap, 1'b0);
    check_latency("against the flood without credits", "quota_quiet_no_credit_largest", Quiet, alone_largest, bound);
    check_minimums("against the flood without credits", Quiet, quiet_min, rows / (2 * Tenants));
    $display("MEASURE quota_flood_rows_largest=%0d cap=%0d", monitor.rows_held_max[Flood], flood_rsp_cap);
    if (monitor.rows_held_max[Flood] > flood_rsp_cap) begin
      fail($sformatf("tb_iso_quota: flooding tenant held %0d response rows, cap %0d", monitor.rows_held_max[Flood],
                     flood_rsp_cap));
    end
    if (monitor.rows_held_max[Flood] < flood_rsp_cap) begin
      fail($sformatf("tb_iso_quota: flooding tenant reached only %0d response rows of %0d",
                     monitor.rows_held_max[Flood], flood_rsp_cap));
    end
    if (monitor.rready_low_cycles != 0) fail("tb_iso_quota: RREADY low while the flood held its rows");
    host_cfg[Flood].credit_percent = 100;
    stop_flood("flood without credits");

    // Write-back entries: every way of two groups of sets dirty, then AW held off
    flood_wb_cap = 4;
    quiet_wb_min = 2;
    $display("tb_iso_quota: write-back entries with AW held off, flood cap %0d, quiet minimum %0d", flood_wb_cap,
             quiet_wb_min);
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);
    set_quota(Flood, RegTenantWbQuota, 1, flood_wb_cap);
    set_quota(Quiet, RegTenantWbQuota, quiet_wb_min, 8);
    tb.u_apb.set_way_mask(Flood, 16'h00FF);
    tb.u_apb.set_way_mask(Quiet, 16'hFF00);
    for (int set = 0; set < 4; set++) begin
      row_t row;
      row = row_t'(1 << 19);
      for (int way = 0; way < 8; way++) begin
        row = tb.row_in_set(Flood, 24 + set, row + 1);
        tb.update(Flood, Flood, row, random_payload(1'b0));
      end
      row = row_t'(1 << 19);
      for (int way = 0; way < 8; way++) begin
        row = tb.row_in_set(Quiet, 28 + set, row + 1);
        tb.update(Quiet, Quiet, row, random_payload(1'b0));
      end
    end
    tb.wait_idle(200000, "dirty fill");
    tb.u_mem.aw_ready_percent = 0;
    reads_before = monitor.ar_count[Flood];
    begin
      row_t row;
      row = row_t'(3 << 18);
      for (int index = 0; index < flood_cap + flood_wb_cap + 16; index++) begin
        row = tb.row_in_set(Flood, 24 + index % 4, row + 1);
        tb.update(Flood, Flood, row, random_payload(1'b0));
      end
      row = row_t'(3 << 18);
      quiet_rows.delete();
      repeat (8 * MemoryLatency) @(posedge tb.clk);
      for (int index = 0; index < quiet_wb_min; index++) begin
        row = tb.row_in_set(Quiet, 28 + index % 4, row + 1);
        quiet_rows.push_back(row);
        tb.update(Quiet, Quiet, row, random_payload(1'b0));
      end
    end
    wait_tenant(Quiet, 20000, "quiet updates with AW held off");
    repeat (MemoryLatency) @(posedge tb.clk);

    // A lookup of a row retired into an entry allocates from the buffer; one merged into an open MSHR would not
    tb.u_apb.read_counter(Quiet, CTR_MISS, misses_before);
    tb.u_apb.read_counter(Quiet, CTR_HIT, hits_before);
    foreach (quiet_rows[index]) tb.lookup(Quiet, Quiet, quiet_rows[index]);
    repeat (2 * MemoryLatency) @(posedge tb.clk);
    tb.u_apb.read_counter(Quiet, CTR_MISS, misses_after);
    tb.u_apb.read_counter(Quiet, CTR_HIT, hits_after);
    reads_during = monitor.ar_count[Flood] - reads_before;
    $display("tb_iso_quota: with AW held off the flood made %0d reads, the quiet tenant's lookups %0d misses %0d hits",
             reads_during, misses_after - misses_before, hits_after - hits_before);
    $display("MEASURE quota_wb_flood_reads=%0d limit=%0d", reads_during, flood_cap + flood_wb_cap + 4);
    if (misses_after - misses_before != quiet_wb_min || hits_after - hits_before != 0) begin
      fail($sformatf("tb_iso_quota: quiet tenant's changed rows did not retire into its %0d reserved entries",
                     quiet_wb_min));
    end
    if (reads_during < flood_cap || reads_during > flood_cap + flood_wb_cap + 4) begin
      fail($sformatf("tb_iso_quota: flood made %0d reads with AW held off, expected %0d to %0d", reads_during,
                     flood_cap, flood_cap + flood_wb_cap + 4));
    end
    tb.u_mem.aw_ready_percent = 100;
    tb.wait_idle(400000, "drain after AW");
    tb.flush_and_check(MAINT_FLUSH, "flush after the quota phases");
    if (monitor.rready_low_cycles != 0) fail("tb_iso_quota: RREADY low out of reset");
    tb.finish();
  end

endmodule
