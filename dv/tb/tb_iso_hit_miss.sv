// Hit, miss and admission counters against known outcomes

module tb_iso_hit_miss;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
  import bzt_sketch_ref_pkg::*;

`include "bzt_iso_common.svh"

  localparam int Tenant = 0;
  localparam int FreshRows = 24;
  localparam int UpdatedRows = 8;
  localparam int MergeSet = 24;
  localparam int RejectSet = 26;
  localparam int BufferSet = 27;
  localparam int FailSet = 28;
  localparam int ProbeSet = 29;

  localparam int AwHoldCycles = 2000;

  bzt_sketch_ref sketch;
  row_t          next_row = row_t'(1 << 12);
  counters_t     earlier;

  // Write handshakes of one watched row
  logic [AddrW-1:0] watched_addr = '1;
  logic [AxiIdW-1:0] watched_id;
  longint unsigned  watched_aw_cycle, watched_b_cycle, watched_ar_cycle;

  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.awvalid && tb.awready && tb.awaddr == watched_addr) begin
      watched_id = tb.awid;
      watched_aw_cycle = cycle;
    end
    if (tb.rst_n && tb.arvalid && tb.arready && tb.araddr == watched_addr) watched_ar_cycle = cycle;
    if (tb.rst_n && tb.bvalid && tb.bready && watched_aw_cycle != 0 && tb.bid == watched_id && watched_b_cycle == 0) begin
      watched_b_cycle = cycle;
    end
  end

  // A fresh row of the tenant's table in a set
  function automatic row_t fresh_in_set(input int set);
    row_t row;
    row = tb.row_in_set(Tenant, set, next_row);
    next_row = row + 1;
    return row;
  endfunction

  // Send a request, keeping the sketch model in step
  task automatic lookup(input row_t row);
    void'(sketch.lookup(Tenant, key_of(Tenant, row)));
    tb.lookup(Tenant, Tenant, row);
  endtask

  task automatic update(input row_t row);
    tb.update(Tenant, Tenant, row, random_payload(1'b0));
  endtask

  // Let every response and retirement land
  task automatic settle(input string what);
    wait_tenant(Tenant, 100000, what);
    repeat (300) @(posedge tb.clk);
  endtask

  // Check the change of every counter but STALLS since the last step
  task automatic step_done(input string what, input int hits, input int misses, input int admits,
                           input int rejects, input int wb_bytes, input int decerrs);
    counters_t later;
    settle(what);
    read_counters(Tenant, later);
    $display("tb_iso_hit_miss: %s, HITS +%0d MISSES +%0d ADMITS +%0d REJECTS +%0d WB_BYTES +%0d DECERRS +%0d", what,
             later[0] - earlier[0], later[1] - earlier[1], later[2] - earlier[2], later[3] - earlier[3],
             later[4] - earlier[4], later[6] - earlier[6]);
    check_counters(what, Tenant, earlier, later, '{hits, misses, admits, rejects, wb_bytes, -1, decerrs});
    earlier = later;
  endtask

  // Fail if the sketch does not give the intended decision, which would make the step's counts wrong
  function automatic void expect_estimates(input string what, input row_t row, input row_t victim, input bit admit);
    int unsigned row_estimate, victim_estimate;
    row_estimate = sketch.estimate(Tenant, key_of(Tenant, row));
    victim_estimate = sketch.estimate(Tenant, key_of(Tenant, victim));
    $display("tb_iso_hit_miss: %s, estimate %0d against the victim's %0d", what, row_estimate, victim_estimate);
    if ((row_estimate > victim_estimate) != admit) begin
      fail($sformatf("tb_iso_hit_miss: %s, estimates %0d and %0d do not give the intended decision; the rows share counters",
                     what, row_estimate, victim_estimate));
    end
  endfunction

  initial begin
    row_t rows[FreshRows];
    row_t merged_lookup, merged_update, resident, rejected, dirty, newcomer, failing, probe;

    tb.start("tb_iso_hit_miss", 2_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 20);
    sketch = new(Tenants);

    // Wait for the sketch clear after reset
    repeat (5000) @(posedge tb.clk);
    read_counters(Tenant, earlier);

    $display("tb_iso_hit_miss: %0d misses into free ways of %0d sets", FreshRows, FreshRows);
    foreach (rows[index]) begin
      rows[index] = fresh_in_set(index);
      lookup(rows[index]);
    end
    step_done("misses into free ways", 0, FreshRows, FreshRows, 0, 0, 0);

    $display("tb_iso_hit_miss: two lookups of each resident row");
    for (int pass = 0; pass < 2; pass++) foreach (rows[index]) lookup(rows[index]);
    step_done("lookup hits", 2 * FreshRows, 0, 0, 0, 0, 0);

    // Requests that follow a miss by a few cycles merge into its MSHR and count as neither
    $display("tb_iso_hit_miss: lookups and updates merged into two pending misses");
    merged_lookup = fresh_in_set(MergeSet);
    merged_update = fresh_in_set(MergeSet + 1);
    lookup(merged_lookup);
    lookup(merged_lookup);
    lookup(merged_lookup);
    update(merged_update);
    lookup(merged_update);
    update(merged_update);
    step_done("merges", 0, 2, 2, 0, 0, 0);

    $display("tb_iso_hit_miss: %0d update hits", UpdatedRows);
    for (int index = 0; index < UpdatedRows; index++) update(rows[index]);
    step_done("update hits", UpdatedRows, 0, 0, 0, 0, 0);

    $display("tb_iso_hit_miss: requests answered DECERR");
    for (int index = 0; index < 5; index++) tb.lookup(Tenant, Tenant, row_t'((1 << 20) + index));
    for (int index = 0; index < 3; index++) tb.update(Tenant, Tenant, row_t'((1 << 21) + index), random_payload(1'b0));
    step_done("decode errors", 0, 0, 0, 0, 0, 8);

    // One way: a row looked up 16 times holds the way against a newcomer, whose estimate cannot exceed 15
    $display("tb_iso_hit_miss: one way, a resident row at the top count against a newcomer");
    tb.u_apb.set_way_mask(Tenant, 16'h0001);
    resident = fresh_in_set(RejectSet);
    rejected = fresh_in_set(RejectSet);
    lookup(resident);
    settle("resident row");
    for (int index = 0; index < 15; index++) lookup(resident);
    settle("resident hits");
    lookup(rejected);
    expect_estimates("first newcomer lookup", rejected, resident, 1'b0);
    settle("first newcomer lookup");
    lookup(rejected);
    expect_estimates("second newcomer lookup", rejected, resident, 1'b0);
    step_done("rejected newcomer", 15, 3, 1, 2, 0, 0);

    // A dirty row evicted while AW is held stays in the write-back buffer, and its lookup allocates from there.
    // Its W beats may already have left ahead of AW, and a request to a row whose write awaits B is held until
    // the B, so the lookup may be answered either with AW still held or after the B.
    $display("tb_iso_hit_miss: one way, a dirty row evicted into the write-back buffer with AW held off");
    dirty = fresh_in_set(BufferSet);
    newcomer = fresh_in_set(BufferSet);
    update(dirty);
    step_done("update miss into a free way", 0, 1, 1, 0, 0, 0);
    watched_addr = ref_model.row_addr(Tenant, dirty);
    tb.u_mem.aw_ready_percent = 0;
    lookup(newcomer);
    expect_estimates("newcomer over the dirty row", newcomer, dirty, 1'b1);
    settle("newcomer over the dirty row");
    lookup(dirty);
    expect_estimates("dirty row from the buffer", dirty, newcomer, 1'b0);
    begin
      longint unsigned sent;
      bit held;
      sent = cycle;
      while (tenant_busy(Tenant) && cycle - sent < AwHoldCycles) @(posedge tb.clk);
      held = tenant_busy(Tenant);
      $display("tb_iso_hit_miss: %0d W beats taken ahead of their AW", tb.u_mem.w_beats_ahead);
      tb.u_mem.aw_ready_percent = 80;
      settle("lookup from the write-back buffer");
      $display("tb_iso_hit_miss: lookup sent at cycle %0d, AW released at %0d, its row's AW at %0d, B at %0d and last AR at %0d, answered at %0d",
               sent, sent + AwHoldCycles, watched_aw_cycle, watched_b_cycle, watched_ar_cycle,
               monitor.samples[Tenant][monitor.samples[Tenant].size() - 1].first_cycle);
      $display("MEASURE hit_miss_buffer_lookup_held_to_b=%0d", held);
    end
    step_done("lookup from the write-back buffer and its row's write-back", 0, 2, 1, 1, 256, 0);
    tb.u_apb.set_way_mask(Tenant, 16'hFFFF);

    $display("tb_iso_hit_miss: flush of the table, %0d dirty rows", UpdatedRows + 1);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, Tenant, Tenant, 100000);
    step_done("flush", 0, 0, 0, 0, 256 * (UpdatedRows + 1), 0);

    // The same eviction with a write that fails on B. The held requests get POISON, and with an MSHR cap of 1
    // a further miss of the tenant completes only if their MSHR was freed.
    $display("tb_iso_hit_miss: one way, MSHR cap 1, a dirty row evicted with AW held off whose write fails on B");
    set_quota(Tenant, RegTenantMshrQuota, 1, 1);
    tb.u_apb.set_way_mask(Tenant, 16'h0001);
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h3);
    failing = fresh_in_set(FailSet);
    newcomer = fresh_in_set(FailSet);
    update(failing);
    step_done("update miss of the failing row", 0, 1, 1, 0, 0, 0);
    tb.u_mem.inject_write_error_once(ref_model.row_addr(Tenant, failing), AXI_SLVERR);
    tb.u_mem.aw_ready_percent = 0;
    lookup(newcomer);
    expect_estimates("newcomer over the failing row", newcomer, failing, 1'b1);
    settle("newcomer over the failing row");
    ref_model.poison_key(key_of(Tenant, failing), 1'b1);
    update(failing);
    lookup(failing);
    repeat (AwHoldCycles) @(posedge tb.clk);
    tb.u_mem.aw_ready_percent = 80;
    settle("requests held by the failing write");
    begin
      logic [31:0] status, logged_row, count;
      tb.u_apb.read(RegErrStatus, status);
      tb.u_apb.read(RegErrKey, logged_row);
      tb.u_apb.read(RegErrCount, count);
      $display("tb_iso_hit_miss: after the failed write ERR_STATUS %h ERR_ROW %0d ERR_COUNT %0d", status, logged_row,
               count);
      if (status[7:4] != ERR_WRITE || status[10:8] != Tenant || status[21:16] != Tenant || status[1] ||
          logged_row[27:0] != failing || count != 1) begin
        fail($sformatf("tb_iso_hit_miss: failed write logged as ERR_STATUS %h row %0d count %0d, expected one WRITE of row %0d",
                       status, logged_row[27:0], count, failing));
      end
    end
    probe = fresh_in_set(ProbeSet);
    lookup(probe);
    wait_tenant(Tenant, 5000, "miss after the failed write at an MSHR cap of 1");
    begin
      counters_t later;
      repeat (300) @(posedge tb.clk);
      read_counters(Tenant, later);
      $display("tb_iso_hit_miss: failed write step, HITS +%0d MISSES +%0d ADMITS +%0d REJECTS +%0d WB_BYTES +%0d",
               later[0] - earlier[0], later[1] - earlier[1], later[2] - earlier[2], later[3] - earlier[3],
               later[4] - earlier[4]);
      check_counters("failed write", Tenant, earlier, later, '{0, 3, -1, -1, 256, -1, 0});
      if (later[2] - earlier[2] + later[3] - earlier[3] != 3) begin
        fail("tb_iso_hit_miss: failed write, ADMITS and REJECTS do not add up to MISSES");
      end
      earlier = later;
    end

    // Clear the poison, after which the row reads its value in HBM, without the update the failed write carried
    tb.u_apb.poison_clear(Tenant, 1'b0, 200000);
    ref_model.poison_key(key_of(Tenant, failing), 1'b0);
    ref_model.forget_row(ref_model.row_addr(Tenant, failing));
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h3);
    lookup(failing);
    settle("lookup after the poison clear");
    set_quota(Tenant, RegTenantMshrQuota, tb.NumMshrs / (2 * Tenants), tb.NumMshrs);
    tb.u_apb.set_way_mask(Tenant, 16'hFFFF);
    read_counters(Tenant, earlier);

    tb.flush_and_check(MAINT_FLUSH, "flush after the counter steps");
    tb.finish();
  end

endmodule
