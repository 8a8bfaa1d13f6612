// A fill with a dirty victim while the write-back buffer is full

module tb_iso_wbfull;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_iso_common.svh"

  localparam int Filler = 0;
  localparam int Victim = 1;
  localparam int FillerSets = 20;
  localparam int FillerUpdates = 24;
  localparam int VictimSet = 21;
  localparam int AloneSet = 22;

  // One lookup of the victim tenant alone, checked against the expected counter changes
  task automatic victim_lookup(input string what, input row_t row, input int expected[7]);
    counters_t earlier, later;
    read_counters(Victim, earlier);
    tb.lookup(Victim, Victim, row);
    wait_tenant(Victim, 3000, what);
    repeat (64) @(posedge tb.clk);
    read_counters(Victim, later);
    check_counters(what, Victim, earlier, later, expected);
  endtask

  initial begin
    row_t dirty_row, fresh_row, alone_row, row;
    longint unsigned alone_largest, largest, bound;
    real mean;
    int count;
    counters_t filler_before, filler_after, victim_before, victim_after;

    tb.start("tb_iso_wbfull", 2_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 20);
    tb.u_mem.read_latency_min = 150;
    tb.u_mem.read_latency_max = 150;
    tb.u_mem.ar_ready_percent = 100;

    // Reserve one entry for the filler, which sends updates, and none for the tenants that do not, so that
    // the filler can take the whole buffer
    for (int tenant = 0; tenant < Tenants; tenant++) set_quota(tenant, RegTenantWbQuota, 0, NumWbEntries);
    set_quota(Filler, RegTenantWbQuota, 1, NumWbEntries);

    // Place the filler's dirty row in way 1 of the victim tenant's set, then keep the filler to way 0
    $display("tb_iso_wbfull: clean rows in way 0 of %0d sets, a dirty row in way 1 of set %0d", FillerSets,
             VictimSet);
    tb.u_apb.set_way_mask(Filler, 16'h0002);
    tb.u_apb.set_way_mask(Victim, 16'h0002);
    dirty_row = tb.row_in_set(Filler, VictimSet, 0);
    tb.update(Filler, Filler, dirty_row, random_payload(1'b0));
    tb.wait_idle(50000, "dirty row");
    tb.u_apb.set_way_mask(Filler, 16'h0001);
    for (int set = 0; set < FillerSets; set++) tb.lookup(Filler, Filler, tb.row_in_set(Filler, set, 0));
    tb.wait_idle(50000, "placement");

    // The victim tenant's miss latency alone, on a set with a free way
    monitor.clear_samples();
    alone_row = tb.row_in_set(Victim, AloneSet, 0);
    tb.lookup(Victim, Victim, alone_row);
    wait_tenant(Victim, 3000, "miss alone");
    monitor.miss_figures(Victim, alone_largest, mean, count);

    $display("tb_iso_wbfull: AW held off, %0d update misses whose changed rows need entries", FillerUpdates);
    read_counters(Filler, filler_before);
    tb.u_mem.aw_ready_percent = 0;
    row = row_t'(1 << 18);
    for (int index = 0; index < FillerUpdates; index++) begin
      row = tb.row_in_set(Filler, index % FillerSets, row + 1);
      tb.update(Filler, Filler, row, random_payload(1'b0));
    end
    wait_tenant(Filler, 20000, "filler updates");
    repeat (2000) @(posedge tb.clk);

    $display("tb_iso_wbfull: lookup whose victim is dirty, twice with the buffer full");
    fresh_row = tb.row_in_set(Victim, VictimSet, 0);
    monitor.clear_samples();
    victim_lookup("first lookup with the buffer full", fresh_row, '{0, 1, 1, 0, 0, 0, 0});
    victim_lookup("second lookup with the buffer full", fresh_row, '{0, 1, 1, 0, 0, 0, 0});
    bound = interference_bound(1, 1, FillerUpdates < tb.NumMshrs ? FillerUpdates : tb.NumMshrs, 1'b0);
    monitor.miss_figures(Victim, largest, mean, count);
    $display("MEASURE wbfull_miss_latency=%0d alone=%0d limit=%0d", largest, alone_largest, alone_largest + bound);
    if (count != 2 || largest > alone_largest + bound) begin
      fail($sformatf("tb_iso_wbfull: %0d misses with the buffer full, largest %0d cycles less memory time, limit %0d",
                     count, largest, alone_largest + bound));
    end
    check_minimums("lookups with the buffer full", Victim, tb.NumMshrs / (2 * Tenants), tb.NumRespRows / (2 * Tenants));
    if (monitor.aw_count[Filler] != 0 || monitor.aw_count[Victim] != 0) fail("tb_iso_wbfull: AW handshake while held off");

    $display("tb_iso_wbfull: AW released, the row is placed on its next miss");
    tb.u_mem.aw_ready_percent = 100;
    tb.wait_idle(50000, "write-back drain");
    repeat (2000) @(posedge tb.clk);
    read_counters(Filler, filler_after);
    check_counters("filler after the drain", Filler, filler_before, filler_after,
                   '{0, FillerUpdates, 0, FillerUpdates, FillerUpdates * 256, -1, 0});
    read_counters(Victim, victim_before);
    victim_lookup("lookup after the drain", fresh_row, '{0, 1, 1, 0, -1, 0, 0});
    victim_lookup("lookup of the placed row", fresh_row, '{1, 0, 0, 0, 0, 0, 0});
    repeat (1000) @(posedge tb.clk);
    read_counters(Victim, victim_after);
    check_counters("victim tenant's write-back", Victim, victim_before, victim_after, '{1, 1, 1, 0, 256, 0, 0});

    tb.flush_and_check(MAINT_FLUSH, "flush after the full buffer");
    tb.finish();
  end

endmodule
