// A tenant stalled on response credits or on its payload blocks only itself

module tb_iso_stall;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_iso_common.svh"

  localparam int Stalled = 0;
  localparam int First = 1;
  localparam int Second = 2;
  localparam int HotRows = 32;
  localparam int HitLookups = 1000;
  localparam int MissLookups = 16;
  localparam int MissGap = 200;
`ifdef BZT_LAYOUT
  localparam int MshrMinimum = LayoutMshrs / (2 * LayoutTenants);
  localparam int RowMinimum = LayoutRespRows / 4;
`else
  localparam int MshrMinimum = MaxMshrs / (2 * MaxTenants);
  localparam int RowMinimum = MaxRespRows / 4;
`endif

  row_t            fresh_next = row_t'(1 << 16);
  int              miss_gap = MissGap;
  longint unsigned alone_cycles, alone_hit, alone_miss, pair_alone_cycles;
  int              rsp_cap;

  // Stream resident rows back to back, from the first tenant alone or from both running tenants; return the
  // cycles taken and the first tenant's largest latency
  task automatic hit_stream(input string what, input bit pair, output longint unsigned cycles,
                            output longint unsigned largest);
    longint unsigned start_cycle;
    monitor.clear_samples();
    start_cycle = cycle;
    for (int index = 0; index < 2 * HitLookups; index++) begin
      if (!pair) begin
        tb.lookup(First, First, row_t'(index % HotRows));
      end else if (index % 2 == 0) begin
        tb.lookup(First, First, row_t'((index / 2) % HotRows));
      end else begin
        tb.lookup(Second, Second, row_t'((index / 2 * 7) % HotRows));
      end
    end
    wait_tenant(First, 100000, what);
    wait_tenant(Second, 100000, what);
    cycles = cycle - start_cycle;
    largest = 0;
    for (int tenant = First; tenant <= Second; tenant++) begin
      foreach (monitor.samples[tenant][index]) begin
        if (monitor.samples[tenant][index].miss) fail($sformatf("tb_iso_stall: %s, a resident row missed", what));
      end
    end
    foreach (monitor.samples[First][index]) begin
      if (monitor.samples[First][index].block_cycles > largest) largest = monitor.samples[First][index].block_cycles;
    end
    $display("tb_iso_stall: %s, %0d hits in %0d cycles, first tenant's largest latency %0d", what, 2 * HitLookups,
             cycles, largest);
    if (!pair) check_minimums(what, First, MshrMinimum, RowMinimum);
  endtask

  // The first tenant misses at a low rate
  task automatic miss_stream(input string what);
    monitor.clear_samples();
    for (int index = 0; index < MissLookups; index++) begin
      tb.lookup(First, First, fresh_next, miss_gap);
      fresh_next++;
    end
    wait_tenant(First, 100000, what);
    check_minimums(what, First, MshrMinimum, RowMinimum);
  endtask

  // Check the first tenant's hits and misses against its figures alone plus the bound, then run both
  // tenants' stream, which has hits of another tenant in the data array, so no bound applies to it
  task automatic stalled_streams(input string what, input string name, input longint unsigned bound);
    longint unsigned cycles, largest;
    hit_stream(what, 1'b0, cycles, largest);
    $display("MEASURE stall_%s_hit_cycles=%0d limit=%0d", name, cycles, alone_cycles + bound);
    $display("MEASURE stall_%s_hit_latency=%0d limit=%0d", name, largest, alone_hit + bound);
    if (cycles > alone_cycles + bound || largest > alone_hit + bound) begin
      fail($sformatf("tb_iso_stall: %s, %0d cycles and latency %0d against %0d and %0d alone, bound %0d", what,
                     cycles, largest, alone_cycles, alone_hit, bound));
    end
    miss_stream({what, ", misses"});
    check_latency({what, ", misses"}, {"stall_", name, "_miss_latency"}, First, alone_miss, bound);
    hit_stream({what, ", both tenants"}, 1'b1, cycles, largest);
    $display("MEASURE stall_%s_pair_hit_cycles=%0d alone=%0d (no bound)", name, cycles, pair_alone_cycles);
  endtask

  // Start a flush of each tenant; the running tenant's completes while the stalled one's waits
  task automatic maintenance_check(input string what);
    logic [31:0] done, status;
    tb.u_apb.write(RegMaintCmd, {13'h0, 3'(Stalled), 2'b00, 6'h0, 4'h0, SCOPE_TENANT, MAINT_FLUSH});
    tb.u_apb.write(RegMaintCmd, {13'h0, 3'(First), 2'b00, 6'h0, 4'h0, SCOPE_TENANT, MAINT_FLUSH});
    tb.u_apb.wait_done(First, 50000, $sformatf("%s, flush of the running tenant", what));
    tb.u_apb.read(RegMaintDone, done);
    tb.u_apb.read(RegMaintStatus, status);
    $display("tb_iso_stall: %s, running tenant's flush done, stalled tenant's done %0d waiting %0d", what,
             done[Stalled], status[Stalled]);
    if (done[Stalled] || !status[Stalled]) begin
      fail($sformatf("tb_iso_stall: %s, the stalled tenant's flush did not wait for its request", what));
    end
  endtask

  initial begin
    longint unsigned largest;
    real mean;
    int count;

    tb.start("tb_iso_stall", 3_000_000);
    tb.hosts_default();

    // Keep few response credits banked, so that the stalled tenant stops soon after its host does
    host_cfg[Stalled].credit_limit = 2;
    tb.default_tables(1 << 20);
    tb.u_mem.read_latency_min = 200;
    tb.u_mem.read_latency_max = 200;
    tb.u_mem.ar_ready_percent = 100;

    // Space the misses out by the memory's deferral too, so that they stay within the minimums
    if (tb.u_mem.r_defer_percent > 0) miss_gap = MissGap + tb.u_mem.r_defer_max;
    rsp_cap = tb.NumRespRows / 4;
    set_quota(Stalled, RegTenantRspQuota, tb.NumRespRows / 16, rsp_cap);
    set_quota(First, RegTenantRspQuota, RowMinimum, tb.NumRespRows);
    for (int row = 0; row < HotRows; row++) begin
      tb.lookup(First, First, row_t'(row));
      tb.lookup(Second, Second, row_t'(row));
      tb.lookup(Stalled, Stalled, row_t'(row));
    end
    tb.wait_idle(100000, "warm-up");

    $display("tb_iso_stall: running tenants alone");
    hit_stream("first tenant alone", 1'b0, alone_cycles, alone_hit);
    miss_stream("misses alone");
    monitor.miss_figures(First, alone_miss, mean, count);
    hit_stream("both tenants alone", 1'b1, pair_alone_cycles, largest);
    $display("MEASURE stall_alone_hit_cycles=%0d latency=%0d miss=%0d", alone_cycles, alone_hit, alone_miss);

    // Every request of the stalled tenant holds a response row, so it holds at most its cap of MSHRs
    $display("tb_iso_stall: stalled tenant grants no response credit");
    host_cfg[Stalled].credit_percent = 0;
    for (int index = 0; index < 48; index++) tb.lookup(Stalled, Stalled, row_t'(index % 2 == 0 ? index : 4096 + index));
    repeat (2000) @(posedge tb.clk);
    $display("tb_iso_stall: stalled tenant has %0d requests outstanding, %0d issued and not answered",
             ref_model.outstanding(Stalled), monitor.issued[Stalled] - monitor.answered[Stalled]);
    monitor.rready_low_cycles = 0;
    stalled_streams("without credits", "credit", interference_bound(1, 1, rsp_cap, 1'b0));
    $display("MEASURE stall_rows_held=%0d cap=%0d", monitor.rows_held_max[Stalled], rsp_cap);
    if (monitor.rows_held_max[Stalled] != rsp_cap) begin
      fail($sformatf("tb_iso_stall: stalled tenant held %0d response rows, cap %0d", monitor.rows_held_max[Stalled],
                     rsp_cap));
    end
    maintenance_check("without credits");
    if (monitor.rready_low_cycles != 0) fail("tb_iso_stall: RREADY low while a tenant held back its credits");
    host_cfg[Stalled].credit_percent = 100;
    tb.u_apb.wait_done(Stalled, 100000, "flush of the stalled tenant after credits resume");
    wait_tenant(Stalled, 100000, "stalled tenant after credits resume");

    // Nothing of the stalled tenant issues, so it holds no MSHR
    $display("tb_iso_stall: stalled tenant holds back an update's payload");
    host_cfg[Stalled].payload_percent = 0;
    tb.update(Stalled, Stalled, row_t'(3), random_payload(1'b0));
    for (int index = 0; index < 8; index++) tb.lookup(Stalled, Stalled, row_t'(index));
    repeat (500) @(posedge tb.clk);
    stalled_streams("payload held", "payload", interference_bound(1, 1, 0, 1'b0));
    maintenance_check("payload held");
    if (ref_model.outstanding(Stalled) != 9) begin
      fail($sformatf("tb_iso_stall: %0d of the stalled tenant's 9 requests outstanding while its payload was held",
                     ref_model.outstanding(Stalled)));
    end
    host_cfg[Stalled].payload_percent = 100;
    tb.u_apb.wait_done(Stalled, 100000, "flush of the stalled tenant after its payload");
    wait_tenant(Stalled, 100000, "stalled tenant after its payload");

    if (monitor.rready_low_cycles != 0) fail("tb_iso_stall: RREADY low out of reset");
    tb.flush_and_check(MAINT_FLUSH, "flush after the stalls");
    tb.finish();
  end

endmodule
