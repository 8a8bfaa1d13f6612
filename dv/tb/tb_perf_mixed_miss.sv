// Read bandwidth of a mixed all-miss stream, half lookups and half updates, with dirty victims

module tb_perf_mixed_miss;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int Misses = 6000;
  localparam int Ways = 16;
  localparam longint unsigned FirstMissRow = 1 << 16;

  `BZT_HARNESS

  bit              measuring;
  longint unsigned w_beats;
  longint unsigned first_w_cycle;
  longint unsigned last_w_cycle;
  longint unsigned measured_cycles;
  longint unsigned reads_in_flight;
  longint unsigned payload_beats;

  // Count W beats, payload beats and reads in flight while measuring
  always @(posedge tb.clk) begin
    if (measuring) begin
      measured_cycles++;
      reads_in_flight += tb.u_mem.reads.size();
      if (tb.pay_tvalid && tb.pay_tready) payload_beats++;
    end
    if (measuring && tb.wvalid && tb.wready) begin
      if (w_beats == 0) first_w_cycle = cycle;
      last_w_cycle = cycle;
      w_beats++;
    end
  end

  function automatic row_t miss_row(input int index);
    return row_t'(FirstMissRow + longint'(index / tb.NumTenants));
  endfunction

  task automatic set_all_masks(input logic [15:0] mask);
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) tb.u_apb.set_way_mask(tenant, mask);
  endtask

  task automatic sum_counter(input counter_e counter, output longint unsigned total);
    total = 0;
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      logic [31:0] value;
      tb.u_apb.read_counter(tenant, counter, value);
      total += value;
    end
  endtask

  task automatic clear_counters();
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      for (int counter = 0; counter <= int'(CTR_DECERR); counter++) begin
        tb.u_apb.write(tb.u_apb.counter_reg(tenant, counter_e'(counter)), '0);
      end
    end
  endtask

  initial begin
    int              per_set[];
    int              placed, candidate;
    longint unsigned admits, rejects, misses, wb_bytes, stalls, writes_before;
    real             read_bandwidth, write_bandwidth;

    tb.start("tb_perf_mixed_miss", 600_000);
    tb.hosts_default();
    tb.default_tables(1 << 20);
    tb.u_mem.read_latency_min = 150;
    tb.u_mem.read_latency_max = 150;
    tb.u_mem.write_latency_min = 150;
    tb.u_mem.write_latency_max = 150;
    tb.u_mem.ar_ready_percent = 100;
    tb.u_mem.aw_ready_percent = 100;
    tb.u_mem.w_ready_percent = 100;
    tb.u_mem.interleave = 1'b0;

    // Fill every way of every set with a dirty row, exactly sixteen rows a set
    per_set = new[tb.NumSets];
    placed = 0;
    candidate = 0;
    while (placed < tb.NumSets * Ways) begin
      int tenant, set;
      row_t row;
      tenant = candidate % tb.NumTenants;
      row = row_t'(candidate / tb.NumTenants);
      set = tb.set_of(tenant, row);
      if (per_set[set] < Ways) begin
        tb.update(tenant, tenant, row, random_payload(1'b0));
        per_set[set]++;
        placed++;
      end
      candidate++;
    end
    $display("tb_perf_mixed_miss: filling %0d ways with dirty rows", placed);
    tb.wait_idle(200000, "dirty fill");
    sum_counter(CTR_ADMIT, admits);
    if (admits != longint'(placed) || tb.u_mem.write_bursts != 0) begin
      fail($sformatf("tb_perf_mixed_miss: fill admitted %0d of %0d rows and wrote %0d", admits, placed,
                     tb.u_mem.write_bursts));
    end

    // Look up every row to come with an empty way mask, so that it is counted but not placed. Updates
    // are not counted, and without this each miss would tie with its victim and be written back
    // instead of placed.
    set_all_masks(16'h0000);
    for (int index = 0; index < Misses; index++) begin
      tb.lookup(index % tb.NumTenants, index % tb.NumTenants, miss_row(index));
    end
    tb.wait_idle(200000, "sketch lookups");
    set_all_masks(16'hFFFF);
    if (tb.u_mem.write_bursts != 0) fail("tb_perf_mixed_miss: a lookup with an empty way mask evicted a row");
    repeat (500) @(posedge tb.clk);

    // Misses alternating between lookups and updates over every tenant
    clear_counters();
    tb.u_mem.read_bursts = 0;
    tb.u_mem.read_beats = 0;
    writes_before = tb.u_mem.write_bursts;
    measuring = 1'b1;
    $display("tb_perf_mixed_miss: %0d misses over %0d tenants, half of them updates", Misses, tb.NumTenants);
    for (int index = 0; index < Misses; index++) begin
      if ((index / tb.NumTenants) % 2 == 0) begin
        tb.lookup(index % tb.NumTenants, index % tb.NumTenants, miss_row(index));
      end else begin
        tb.update(index % tb.NumTenants, index % tb.NumTenants, miss_row(index), random_payload(1'b0));
      end
    end
    tb.wait_idle(300000, "mixed miss stream");
    repeat (2000) @(posedge tb.clk);
    measuring = 1'b0;

    read_bandwidth = real'(tb.u_mem.read_beats) /
                     real'(tb.u_mem.last_r_cycle - tb.u_mem.first_ar_cycle + 1);
    write_bandwidth = w_beats == 0 ? 0.0 : real'(w_beats) / real'(last_w_cycle - first_w_cycle + 1);
    sum_counter(CTR_MISS, misses);
    sum_counter(CTR_ADMIT, admits);
    sum_counter(CTR_REJECT, rejects);
    sum_counter(CTR_WB_ROW, wb_bytes);
    sum_counter(CTR_STALL, stalls);
    $display("tb_perf_mixed_miss: %0d read bursts, %0d beats from cycle %0d to %0d", tb.u_mem.read_bursts,
             tb.u_mem.read_beats, tb.u_mem.first_ar_cycle, tb.u_mem.last_r_cycle);
    $display("tb_perf_mixed_miss: %0d write bursts, %0d W beats from cycle %0d to %0d",
             tb.u_mem.write_bursts - writes_before, w_beats, first_w_cycle, last_w_cycle);
    $display("tb_perf_mixed_miss: counters %0d misses, %0d admitted, %0d rejected, %0d write-back bytes",
             misses, admits, rejects, wb_bytes);
    $display("tb_perf_mixed_miss: %0d cycles, %0.1f reads in flight, %0.3f payload beats a cycle, %0d stalls",
             measured_cycles, real'(reads_in_flight) / real'(measured_cycles),
             real'(payload_beats) / real'(measured_cycles), stalls);
    $display("MEASURE mixed_miss_read_bandwidth=%0.4f target=0.90", read_bandwidth);
    $display("MEASURE mixed_miss_write_bandwidth=%0.4f", write_bandwidth);
    if (tb.u_mem.read_bursts != Misses) begin
      fail($sformatf("tb_perf_mixed_miss: %0d reads for %0d misses", tb.u_mem.read_bursts, Misses));
    end
    if (misses != Misses || wb_bytes != 256 * longint'(tb.u_mem.write_bursts - writes_before)) begin
      fail($sformatf("tb_perf_mixed_miss: counters show %0d misses and %0d write-back bytes", misses,
                     wb_bytes));
    end
    if (tb.u_mem.write_bursts - writes_before < Misses / 2) begin
      fail($sformatf("tb_perf_mixed_miss: %0d writes for %0d misses, fewer than one for each update",
                     tb.u_mem.write_bursts - writes_before, Misses));
    end
    if (read_bandwidth < 0.90) begin
      fail($sformatf("tb_perf_mixed_miss: read bandwidth %0.4f under 0.90", read_bandwidth));
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
