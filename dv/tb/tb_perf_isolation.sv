// Zipf hit rate against a scanning tenant on disjoint ways

module tb_perf_isolation;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int ZipfTenant = 0;
  localparam int ScanTenant = 1;
  localparam int ZipfRowsLog2 = 18;
  localparam int ZipfRows = 1 << ZipfRowsLog2;
  localparam real ZipfExponent = 1.0;
  localparam longint unsigned ZipfSeed = 64'h0000_2F1B_5EED_0001;
  localparam int AgingWindow = 8192;
  localparam int WarmLookups = 16 * AgingWindow;
  localparam int WindowLookups = 4 * AgingWindow;
  localparam int SettleLookups = AgingWindow;
  localparam real Limit = 0.01;

  // Streams of the generator
  localparam int StreamWarm = 1;
  localparam int StreamFirst = 2;
  localparam int StreamBefore = 3;
  localparam int StreamSettle = 4;
  localparam int StreamAfter = 5;

  `BZT_HARNESS

  real             zipf_cdf[ZipfRows];
  bit              scanning;
  longint unsigned scan_next;

  // Build the Zipf distribution over row ranks
  function automatic void build_cdf();
    real total;
    total = 0.0;
    for (int rank = 0; rank < ZipfRows; rank++) begin
      total += 1.0 / ((rank + 1.0) ** ZipfExponent);
      zipf_cdf[rank] = total;
    end
    for (int rank = 0; rank < ZipfRows; rank++) zipf_cdf[rank] /= total;
  endfunction

  // Row of a uniform number. An odd multiplier scatters the ranks over the table so that hot rows
  // are not neighbours.
  function automatic row_t zipf_row(input real uniform);
    int low, high;
    low = 0;
    high = ZipfRows - 1;
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (zipf_cdf[middle] > uniform) high = middle;
      else low = middle + 1;
    end
    return row_t'((longint'(low) * 64'h9E37_79B1) & (ZipfRows - 1));
  endfunction

  function automatic real stream_uniform(input int stream, input longint unsigned index);
    return real'(splitmix64(splitmix64(ZipfSeed + longint'(stream)) + index) >> 11) / 9007199254740992.0;
  endfunction

  // Draw the lookups of a stream, one from each of as many equal slices of the distribution, in a
  // random order. Stratifying keeps the share of head and tail rows the same in every window, so
  // that windows differ by the cache alone and not by the luck of the draw.
  task automatic draw_stream(input int stream, input int lookups, output row_t rows[$]);
    int slice[];
    slice = new[lookups];
    foreach (slice[index]) slice[index] = index;
    for (int index = lookups - 1; index > 0; index--) begin
      int other, swap;
      other = int'(splitmix64(splitmix64(ZipfSeed ^ 64'h5151) + longint'(stream) * 1_000_003 + index) %
                   longint'(index + 1));
      swap = slice[index];
      slice[index] = slice[other];
      slice[other] = swap;
    end
    rows.delete();
    foreach (slice[index]) rows.push_back(zipf_row((real'(slice[index]) + stream_uniform(stream, index)) /
                                                   real'(lookups)));
  endtask

  // Keep the scanning tenant's queue full of rows it has never used
  always @(posedge tb.clk) begin
    if (scanning && host_queue[ScanTenant].size() < 32) begin
      tb.lookup(ScanTenant, ScanTenant, row_t'(scan_next));
      scan_next++;
    end
  end

  // Wait until every request of one tenant was sent and answered
  task automatic wait_tenant(input int tenant, input longint unsigned timeout, input string what);
    longint unsigned start_cycle, last_report;
    start_cycle = cycle;
    last_report = cycle;
    while ((host_busy[tenant] || host_queue[tenant].size() > 0 || ref_model.outstanding(tenant) > 0) &&
           cycle - start_cycle < timeout) begin
      @(posedge tb.clk);
      if (cycle - last_report >= 50000) begin
        last_report = cycle;
        $display("tb_perf_isolation: %s, cycle %0d, %0d queued, %0d outstanding", what, cycle,
                 host_queue[tenant].size(), ref_model.outstanding(tenant));
      end
    end
    if (host_busy[tenant] || host_queue[tenant].size() > 0 || ref_model.outstanding(tenant) > 0) begin
      fail($sformatf("tb_perf_isolation: %s not drained in %0d cycles", what, timeout));
    end
  endtask

  // Run lookups of one stream on the Zipf tenant and count its hits and misses
  task automatic run_zipf(input int stream, input int lookups, input string what,
                          output longint unsigned hits, output longint unsigned misses);
    logic [31:0] hits_before, misses_before, hits_after, misses_after;
    longint unsigned start_cycle;
    row_t rows[$];
    tb.u_apb.read_counter(ZipfTenant, CTR_HIT, hits_before);
    tb.u_apb.read_counter(ZipfTenant, CTR_MISS, misses_before);
    draw_stream(stream, lookups, rows);
    start_cycle = cycle;
    foreach (rows[index]) tb.lookup(ZipfTenant, ZipfTenant, rows[index]);
    wait_tenant(ZipfTenant, 2_000_000, what);
    tb.u_apb.read_counter(ZipfTenant, CTR_HIT, hits_after);
    tb.u_apb.read_counter(ZipfTenant, CTR_MISS, misses_after);
    hits = 32'(hits_after - hits_before);
    misses = 32'(misses_after - misses_before);
    $display("tb_perf_isolation: %s, %0d lookups in %0d cycles, %0d hits, %0d misses, %0d merged",
             what, lookups, cycle - start_cycle, hits, misses, longint'(lookups) - hits - misses);
  endtask

  initial begin
    longint unsigned warm_hits, warm_misses, first_hits, first_misses;
    longint unsigned before_hits, before_misses, after_hits, after_misses;
    longint unsigned scan_start, scan_window;
    logic [31:0] scan_hits, scan_misses;
    real first_rate, before_rate, after_rate, difference;

    tb.setup("tb_perf_isolation", 3_000_000, 1 << 20);
    build_cdf();

    // Disjoint ways and sketch regions, aging on for both tenants
    tb.u_apb.set_way_mask(ZipfTenant, 16'h00FF);
    tb.u_apb.set_way_mask(ScanTenant, 16'hFF00);
    tb.u_apb.write(tb.u_apb.tenant_reg(ZipfTenant, RegTenantSketch), (32'd8 << 16) | 32'd0);
    tb.u_apb.write(tb.u_apb.tenant_reg(ScanTenant, RegTenantSketch), (32'd8 << 16) | 32'd256);
    for (int tenant = 2; tenant < tb.NumTenants; tenant++) begin
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantSketch), (32'd6 << 16) | 32'(512 + 64 * (tenant - 2)));
    end
    tb.u_apb.write(tb.u_apb.tenant_reg(ZipfTenant, RegTenantAging), AgingWindow);
    tb.u_apb.write(tb.u_apb.tenant_reg(ScanTenant, RegTenantAging), AgingWindow);
    $display("tb_perf_isolation: Zipf exponent %0.2f over %0d rows, windows of %0d lookups, aging every %0d",
             ZipfExponent, ZipfRows, WindowLookups, AgingWindow);

    // Settle the Zipf tenant alone, then measure two windows alone to see how far the figure repeats
    run_zipf(StreamWarm, WarmLookups, "warm-up alone", warm_hits, warm_misses);
    run_zipf(StreamFirst, WindowLookups, "first window alone", first_hits, first_misses);
    run_zipf(StreamBefore, WindowLookups, "window alone", before_hits, before_misses);

    // Start the scan, let it reach its steady state, and measure an equal window
    scanning = 1'b1;
    run_zipf(StreamSettle, SettleLookups, "settle with scan", warm_hits, warm_misses);
    scan_start = scan_next;
    run_zipf(StreamAfter, WindowLookups, "window with scan", after_hits, after_misses);
    scan_window = scan_next - scan_start;
    scanning = 1'b0;
    wait_tenant(ScanTenant, 100_000, "scan drain");
    tb.u_apb.read_counter(ScanTenant, CTR_HIT, scan_hits);
    tb.u_apb.read_counter(ScanTenant, CTR_MISS, scan_misses);
    $display("tb_perf_isolation: scan tenant %0d lookups, %0d during the window, %0d hits, %0d misses", scan_next,
             scan_window, scan_hits, scan_misses);

    first_rate = real'(first_hits) / real'(WindowLookups);
    before_rate = real'(before_hits) / real'(WindowLookups);
    after_rate = real'(after_hits) / real'(WindowLookups);
    difference = after_rate - before_rate;
    $display("tb_perf_isolation: hit rate alone %0.4f in the first window and %0.4f in the second", first_rate,
             before_rate);
    $display("MEASURE isolation_hit_rate_alone=%0.4f", before_rate);
    $display("MEASURE isolation_hit_rate_with_scan=%0.4f", after_rate);
    $display("MEASURE isolation_hit_rate_change=%0.4f target=0.0100", difference);
    if (difference > Limit || difference < -Limit) begin
      fail($sformatf("tb_perf_isolation: hit rate moved from %0.4f to %0.4f, more than %0.2f", before_rate,
                     after_rate, Limit));
    end
    if (scan_window < WindowLookups / 2) begin
      fail($sformatf("tb_perf_isolation: scan queued only %0d lookups during the window", scan_window));
    end
    tb.wait_idle(100000, "drain");
    tb.finish();
  end

endmodule
