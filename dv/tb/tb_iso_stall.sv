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

  row_t fresh_next = row_t'(1 << 16);

  // Both running tenants look up their resident rows back to back; return the cycles taken
  task automatic hit_stream(input string what, output longint unsigned cycles, output longint unsigned largest);
    longint unsigned start_cycle;
    monitor.clear_samples();
    start_cycle = cycle;
    for (int index = 0; index < HitLookups; index++) begin
      tb.lookup(First, First, row_t'(index % HotRows));
      tb.lookup(Second, Second, row_t'((index * 7) % HotRows));
    end
    wait_tenant(First, 100000, what);
    wait_tenant(Second, 100000, what);
    cycles = cycle - start_cycle;
    largest = 0;
    for (int tenant = First; tenant <= Second; tenant++) begin
      foreach (monitor.samples[tenant][index]) begin
        if (monitor.samples[tenant][index].miss) fail($sformatf("tb_iso_stall: %s, a resident row missed", what));
        if (monitor.samples[tenant][index].block_cycles > largest) largest = monitor.samples[tenant][index].block_cycles;
      end
    end
    $display("tb_iso_stall: %s, %0d hits in %0d cycles, largest latency %0d", what, 2 * HitLookups, cycles, largest);
  endtask

  // Both running tenants miss at a low rate
  task automatic miss_stream(input string what);
    monitor.clear_samples();
    for (int index = 0; index < MissLookups; index++) begin
      tb.lookup(First, First, fresh_next, MissGap);
      tb.lookup(Second, Second, fresh_next, MissGap);
      fresh_next++;
    end
    wait_tenant(First, 100000, what);
    wait_tenant(Second, 100000, what);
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
    longint unsigned alone_cycles, alone_hit, cycles, largest, bound, alone_miss, miss_largest;
    real mean;
    int count, rsp_cap;

    tb.start("tb_iso_stall", 3_000_000);
    tb.hosts_default();

    // Keep few response credits banked, so that the stalled tenant stops soon after its host does
    host_cfg[Stalled].credit_limit = 2;
    tb.default_tables(1 << 20);
    tb.u_mem.read_latency_min = 200;
    tb.u_mem.read_latency_max = 200;
    tb.u_mem.ar_ready_percent = 100;
    rsp_cap = tb.NumRespRows / 4;
    set_quota(Stalled, RegTenantRspQuota, tb.NumRespRows / 16, rsp_cap);
    for (int row = 0; row < HotRows; row++) begin
      tb.lookup(First, First, row_t'(row));
      tb.lookup(Second, Second, row_t'(row));
      tb.lookup(Stalled, Stalled, row_t'(row));
    end
    tb.wait_idle(100000, "warm-up");
    bound = interference_bound(1, 1, 0, 1'b0);

    $display("tb_iso_stall: running tenants alone");
    hit_stream("alone", alone_cycles, alone_hit);
    miss_stream("misses alone");
    monitor.miss_figures(First, alone_miss, mean, count);
    monitor.miss_figures(Second, miss_largest, mean, count);
    if (miss_largest > alone_miss) alone_miss = miss_largest;
    $display("MEASURE stall_alone_hit_cycles=%0d", alone_cycles);

    $display("tb_iso_stall: stalled tenant grants no response credit");
    host_cfg[Stalled].credit_percent = 0;
    for (int index = 0; index < 48; index++) tb.lookup(Stalled, Stalled, row_t'(index % 2 == 0 ? index : 4096 + index));
    repeat (2000) @(posedge tb.clk);
    $display("tb_iso_stall: stalled tenant has %0d requests outstanding, %0d issued and not answered",
             ref_model.outstanding(Stalled), monitor.issued[Stalled] - monitor.answered[Stalled]);
    monitor.rready_low_cycles = 0;
    hit_stream("without credits", cycles, largest);
    $display("MEASURE stall_credit_hit_cycles=%0d limit=%0d", cycles, alone_cycles + bound);
    if (cycles > alone_cycles + bound || largest > alone_hit + bound) begin
      fail($sformatf("tb_iso_stall: without credits, %0d cycles and latency %0d against %0d and %0d alone, bound %0d",
                     cycles, largest, alone_cycles, alone_hit, bound));
    end
    miss_stream("misses without credits");
    check_latency("misses without credits", First, alone_miss, interference_bound(1, 1, tb.NumMshrs, 1'b0));
    check_latency("misses without credits", Second, alone_miss, interference_bound(1, 1, tb.NumMshrs, 1'b0));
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

    $display("tb_iso_stall: stalled tenant holds back an update's payload");
    host_cfg[Stalled].payload_percent = 0;
    tb.update(Stalled, Stalled, row_t'(3), random_payload(1'b0));
    for (int index = 0; index < 8; index++) tb.lookup(Stalled, Stalled, row_t'(index));
    repeat (500) @(posedge tb.clk);
    hit_stream("payload held", cycles, largest);
    $display("MEASURE stall_payload_hit_cycles=%0d limit=%0d", cycles, alone_cycles + bound);
    if (cycles > alone_cycles + bound || largest > alone_hit + bound) begin
      fail($sformatf("tb_iso_stall: payload held, %0d cycles and latency %0d against %0d and %0d alone, bound %0d",
                     cycles, largest, alone_cycles, alone_hit, bound));
    end
    miss_stream("misses with the payload held");
    check_latency("misses with the payload held", First, alone_miss, bound);
    check_latency("misses with the payload held", Second, alone_miss, bound);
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
