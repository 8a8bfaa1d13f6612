// Weights and way masks written under traffic

module tb_iso_reprogram;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_iso_common.svh"

  localparam int Window = 100000;
  localparam int Missing = 4;
  localparam int MemoryLatency = 150;
  localparam int FirstSet = 8;
  localparam int MaskSets = 8;
  localparam int Owner = 0;
  localparam int Neighbour = 1;

  bit   flooding;
  row_t flood_next[Missing] = '{default: 0};
  longint unsigned ar_valid_cycles, r_beat_cycles;
  bit   weights_bound = 1'b1;

  // Keep every missing tenant's queue full of rows it has never used
  always @(posedge tb.clk) begin
    if (flooding) begin
      for (int tenant = 0; tenant < Missing; tenant++) begin
        if (host_queue[tenant].size() < 32) begin
          tb.lookup(tenant, tenant, flood_next[tenant]);
          flood_next[tenant]++;
        end
      end
    end
  end

  // Write new weights, wait the settling time of the specification, and measure the shares
  task automatic shares(input int weights[Missing], input string what);
    longint unsigned total;
    int weight_sum;
    weight_sum = 0;
    for (int tenant = 0; tenant < Missing; tenant++) begin
      tb.u_apb.set_weight(tenant, weights[tenant]);
      weight_sum += weights[tenant];
    end
    repeat (2 * MemoryLatency) @(posedge tb.clk);
    monitor.clear_bytes();
    ar_valid_cycles = 0;
    r_beat_cycles = 0;
    monitor.counting = 1'b1;
    repeat (Window) @(posedge tb.clk);
    monitor.counting = 1'b0;
    total = 0;
    for (int tenant = 0; tenant < Missing; tenant++) total += monitor.read_bytes[tenant];
    $display("MEASURE reprogram_%s_ar_valid=%0.4f r_use=%0.4f", what, real'(ar_valid_cycles) / real'(Window),
             real'(r_beat_cycles) / real'(Window));
    for (int tenant = 0; tenant < Missing; tenant++) begin
      real share, target;
      share = total == 0 ? 0.0 : real'(monitor.read_bytes[tenant]) / real'(total);
      target = real'(weights[tenant]) / real'(weight_sum);
      if (!weights_bound) begin
        $display("MEASURE reprogram_%s_share_tenant%0d=%0.4f weight share %0.4f (no limit)", what, tenant, share, target);
        continue;
      end
      $display("MEASURE reprogram_%s_share_tenant%0d=%0.4f target=%0.4f", what, tenant, share, target);
      if (share < target * 0.95 || share > target * 1.05) begin
        fail($sformatf("tb_iso_reprogram: %s, tenant %0d share %0.4f not within 5%% of %0.4f", what, tenant, share,
                       target));
      end
    end
  endtask

  // Look up every row of a list, wait for the answers, and return the hits counted
  task automatic lookup_round(input int tenant, input row_t rows[$], input string what, output int hits);
    logic [31:0] earlier, later;
    tb.u_apb.read_counter(tenant, CTR_HIT, earlier);
    foreach (rows[index]) tb.lookup(tenant, tenant, rows[index]);
    wait_tenant(tenant, 100000, what);
    repeat (64) @(posedge tb.clk);
    tb.u_apb.read_counter(tenant, CTR_HIT, later);
    hits = int'(later - earlier);
  endtask

  initial begin
    row_t old_rows[$], new_rows[$], neighbour_rows[$], more_rows[$];
    int hits, resident;

    tb.start("tb_iso_reprogram", 3_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 24);
    tb.u_mem.read_latency_min = MemoryLatency;
    tb.u_mem.read_latency_max = MemoryLatency;

    // At layout size the 16 MSHRs cover a memory of about 150 cycles. A memory that pauses, sets bursts aside
    // or defers them is slower, the MSHRs then limit the reads, and the weights need not set the shares.
    if (tb.Layout && (tb.u_mem.r_pause_percent > 0 || tb.u_mem.r_step_percent > 0 || tb.u_mem.r_defer_percent > 0)) begin
      weights_bound = 1'b0;
      $display("tb_iso_reprogram: read shares reported without a limit, the MSHRs limit the reads");
    end
    tb.u_mem.ar_ready_percent = 100;

    $display("tb_iso_reprogram: %0d tenants missing continuously, weights written under traffic", Missing);
    flooding = 1'b1;
    repeat (2000) @(posedge tb.clk);
    shares('{4, 2, 1, 1}, "first");
    shares('{1, 1, 4, 2}, "second");
    flooding = 1'b0;
    for (int tenant = 0; tenant < Missing; tenant++) host_queue[tenant].delete();
    tb.wait_idle(100000, "drain of the flood");
    for (int tenant = 0; tenant < Missing; tenant++) tb.u_apb.set_weight(tenant, 1);

    $display("tb_iso_reprogram: dirty rows in every way of %0d sets, then the mask shrinks under traffic", MaskSets);
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);
    tb.u_apb.set_way_mask(Neighbour, 16'h0000);
    for (int set = FirstSet; set < FirstSet + MaskSets; set++) begin
      row_t row;
      row = row_t'(1 << 20);
      for (int way = 0; way < NumWays; way++) begin
        row = tb.row_in_set(Owner, set, row + 1);
        old_rows.push_back(row);
        tb.update(Owner, Owner, row, random_payload(1'b0));
      end
    end
    tb.wait_idle(100000, "dirty fill");

    // New rows looked up three times each, and updates of the old rows, while the masks change
    for (int set = FirstSet; set < FirstSet + MaskSets; set++) begin
      row_t row;
      row = row_t'(2 << 20);
      for (int index = 0; index < 4; index++) begin
        row = tb.row_in_set(Owner, set, row + 1);
        new_rows.push_back(row);
      end
    end
    for (int round = 0; round < 3; round++) begin
      foreach (new_rows[index]) begin
        tb.lookup(Owner, Owner, new_rows[index]);
        tb.update(Owner, Owner, old_rows[$urandom_range(0, old_rows.size() - 1)], random_payload(1'b0));
      end
    end
    repeat (300) @(posedge tb.clk);
    tb.u_apb.set_way_mask(Owner, 16'h00FF);
    tb.u_apb.set_way_mask(Neighbour, 16'hFF00);
    tb.wait_idle(200000, "traffic across the mask change");

    // The neighbour takes the removed ways with rows looked up more often than the owner's
    for (int set = FirstSet; set < FirstSet + MaskSets; set++) begin
      row_t row;
      row = row_t'(1 << 20);
      for (int way = 0; way < 8; way++) begin
        row = tb.row_in_set(Neighbour, set, row + 1);
        neighbour_rows.push_back(row);
      end
    end
    for (int round = 0; round < 5; round++) lookup_round(Neighbour, neighbour_rows, "neighbour placement", hits);
    lookup_round(Neighbour, neighbour_rows, "neighbour before", resident);
    $display("tb_iso_reprogram: %0d of the neighbour's %0d rows resident in the removed ways", resident,
             neighbour_rows.size());
    if (resident == 0) fail("tb_iso_reprogram: the neighbour placed no row in the removed ways");

    // The owner's rows now beat the neighbour's estimates, but must stay inside the new mask
    for (int set = FirstSet; set < FirstSet + MaskSets; set++) begin
      row_t row;
      row = row_t'(3 << 20);
      for (int index = 0; index < 12; index++) begin
        row = tb.row_in_set(Owner, set, row + 1);
        more_rows.push_back(row);
      end
    end
    for (int round = 0; round < 9; round++) lookup_round(Owner, more_rows, "owner rows after the change", hits);
    lookup_round(Neighbour, neighbour_rows, "neighbour after", hits);
    $display("MEASURE reprogram_neighbour_resident=%0d after=%0d", resident, hits);
    if (hits < resident) begin
      fail($sformatf("tb_iso_reprogram: %0d of the neighbour's %0d resident rows still hit after the owner's misses",
                     hits, resident));
    end

    tb.flush_and_check(MAINT_FLUSH, "flush after the mask change");
    tb.finish();
  end

  // Count the cycles with ARVALID high and with an R beat, while the shares are measured. This
  // process stays last in the module, so that the random streams of the processes above are unchanged.
  always @(posedge tb.clk) begin
    if (monitor.counting && tb.arvalid) ar_valid_cycles++;
    if (monitor.counting && tb.rvalid && tb.rready) r_beat_cycles++;
  end

endmodule
