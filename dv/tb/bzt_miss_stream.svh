// Common parts of the miss bandwidth tests with dirty victims, included in each test module

  localparam int Misses = 6000;
  localparam longint unsigned FirstMissRow = 1 << 16;

  `BZT_HARNESS

  bit              measuring;
  longint unsigned w_beats;
  longint unsigned first_w_cycle;
  longint unsigned last_w_cycle;
  longint unsigned measured_cycles;
  longint unsigned reads_in_flight;
  longint unsigned payload_beats;
  longint unsigned writes_before;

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

  // Start the test with a dirty row in every way and the sketch counts of every row to come, then
  // start measuring
  task automatic start_dirty(input string name);
    int              placed;
    longint unsigned admits;
    tb.setup(name, 600_000, 1 << 20);
    tb.fixed_memory(150, 1'b1, 1'b0);

    // Fill every way of every set with a dirty row, exactly sixteen rows a set
    tb.fill_every_way(tb.NumTenants, placed);
    tb.sum_counter(CTR_ADMIT, admits);
    if (admits != longint'(placed) || tb.u_mem.write_bursts != 0) begin
      fail($sformatf("%s: fill admitted %0d of %0d rows and wrote %0d", name, admits, placed,
                     tb.u_mem.write_bursts));
    end

    // Look up every row to come with an empty way mask, so that it is counted but not placed. Updates
    // are not counted, and without this each miss would tie with its victim and be written back
    // instead of placed.
    tb.set_way_masks(16'h0000);
    for (int index = 0; index < Misses; index++) begin
      tb.lookup(index % tb.NumTenants, index % tb.NumTenants, miss_row(index));
    end
    tb.wait_idle(200000, "sketch lookups");
    tb.set_way_masks(16'hFFFF);
    if (tb.u_mem.write_bursts != 0) fail($sformatf("%s: a lookup with an empty way mask evicted a row", name));
    repeat (500) @(posedge tb.clk);

    // Clear the counts and start measuring
    tb.clear_counters();
    tb.u_mem.read_bursts = 0;
    tb.u_mem.read_beats = 0;
    writes_before = tb.u_mem.write_bursts;
    measuring = 1'b1;
  endtask

  // Stop measuring, report the bandwidth and the counters, and check the number of reads
  task automatic report_stream(input string label, output longint unsigned misses,
                               output longint unsigned wb_bytes, output real read_bandwidth);
    longint unsigned admits, rejects, stalls;
    real             write_bandwidth;
    measuring = 1'b0;

    read_bandwidth = real'(tb.u_mem.read_beats) /
                     real'(tb.u_mem.last_r_cycle - tb.u_mem.first_ar_cycle + 1);
    write_bandwidth = w_beats == 0 ? 0.0 : real'(w_beats) / real'(last_w_cycle - first_w_cycle + 1);
    tb.sum_counter(CTR_MISS, misses);
    tb.sum_counter(CTR_ADMIT, admits);
    tb.sum_counter(CTR_REJECT, rejects);
    tb.sum_counter(CTR_WB_ROW, wb_bytes);
    tb.sum_counter(CTR_STALL, stalls);
    $display("%s: %0d read bursts, %0d beats from cycle %0d to %0d", tb.test_name, tb.u_mem.read_bursts,
             tb.u_mem.read_beats, tb.u_mem.first_ar_cycle, tb.u_mem.last_r_cycle);
    $display("%s: %0d write bursts, %0d W beats from cycle %0d to %0d", tb.test_name,
             tb.u_mem.write_bursts - writes_before, w_beats, first_w_cycle, last_w_cycle);
    $display("%s: counters %0d misses, %0d admitted, %0d rejected, %0d write-back bytes", tb.test_name,
             misses, admits, rejects, wb_bytes);
    $display("%s: %0d cycles, %0.1f reads in flight, %0.3f payload beats a cycle, %0d stalls", tb.test_name,
             measured_cycles, real'(reads_in_flight) / real'(measured_cycles),
             real'(payload_beats) / real'(measured_cycles), stalls);
    $display("MEASURE %s_read_bandwidth=%0.4f target=0.90", label, read_bandwidth);
    $display("MEASURE %s_write_bandwidth=%0.4f", label, write_bandwidth);
    if (tb.u_mem.read_bursts != Misses) begin
      fail($sformatf("%s: %0d reads for %0d misses", tb.test_name, tb.u_mem.read_bursts, Misses));
    end
  endtask
