// Poisonings that arrive while a poison clear is in progress

module tb_poison_window;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  localparam int Tenant = 2;
  localparam int Table = 2;

  function automatic key_t key_of(input int table_id, input row_t row);
    key_t key;
    key.table_id = table_t'(table_id);
    key.row = row;
    return key;
  endfunction

  function automatic logic [AddrW-1:0] row_addr(input row_t row);
    return tb.table_base(Table) + (AddrW'(row) << 8);
  endfunction

  // Watch the write of one row on the memory port
  logic [AddrW-1:0] watch_addr;
  logic [AxiIdW-1:0] watch_id;
  longint unsigned watch_aw_cycle;
  longint unsigned watch_b_cycle;
  bit watch_id_valid;

  always @(posedge tb.clk) begin
    if (tb.awvalid && tb.awready && tb.awaddr == watch_addr && !watch_id_valid) begin
      watch_id = tb.awid;
      watch_id_valid = 1'b1;
      watch_aw_cycle = cycle;
    end
    if (tb.bvalid && tb.bready && watch_id_valid && tb.bid == watch_id && watch_b_cycle == 0) begin
      watch_b_cycle = cycle;
    end
  end

  task automatic watch(input row_t row);
    watch_addr = row_addr(row);
    watch_id_valid = 1'b0;
    watch_aw_cycle = 0;
    watch_b_cycle = 0;
  endtask

  task automatic expect_log(input err_code_e code, input row_t row);
    logic [31:0] status, logged_row;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    if (!status[0] || status[7:4] != code || status[10:8] != Tenant || status[21:16] != Table ||
        logged_row[27:0] != row) begin
      fail($sformatf("tb_poison_window: error log %h row %0d, expected code %0d row %0d", status,
                     logged_row[27:0], code, row));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
  endtask

  // Wait for the walk of a command to start and end, with its place not yet done
  task automatic wait_walk_end(input int place);
    logic [31:0] status, done;
    bit seen;
    longint unsigned start;
    seen = 1'b0;
    start = cycle;
    do begin
      tb.u_apb.read(RegMaintStatus, status);
      if (status[9]) seen = 1'b1;
    end while (!(seen && !status[9]) && cycle - start < 100000);
    tb.u_apb.read(RegMaintDone, done);
    if (!seen || status[9]) fail("tb_poison_window: the walk of the clear was not seen to end");
    if (done[place]) fail("tb_poison_window: the clear was done before the write, the window was missed");
    $display("tb_poison_window: walk ended by cycle %0d", cycle);
  endtask

  // Clear the table, or every table, and fail a write-back of the table sent
  // after the walk, with its B after the clear's done or before it
  task automatic window_case(input bit all, input int walk_latency, input int late_latency,
                            input row_t base);
    row_t old_row, dirty_row, late_row, other_row;
    int place;
    longint unsigned done_cycle;

    place = all ? MaintPlaceAll : Tenant;
    old_row = tb.row_in_set(Table, 5, base);
    dirty_row = tb.row_in_set(Table, tb.NumSets - 1, base + 1000);
    late_row = tb.row_in_set(Table, 3, base + 2000);
    other_row = tb.row_in_set(Table, 3, late_row + 1);
    $display("tb_poison_window: %s clear, late write latency %0d, rows %0d (poisoned before), %0d (last set), %0d and %0d (set 3)",
             all ? "all" : "table", late_latency, old_row, dirty_row, late_row, other_row);
    tb.u_mem.write_latency_min = walk_latency;
    tb.u_mem.write_latency_max = walk_latency;

    // Poison one key before the clear
    tb.update(Tenant, Table, old_row, random_payload(1'b0));
    tb.wait_idle(20000, "dirty row");
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_mem.inject_write_error_once(row_addr(old_row), AXI_SLVERR);
    tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, Table, Tenant, 100000);
    ref_model.poison_key(key_of(Table, old_row), 1'b1);
    tb.lookup(Tenant, Table, old_row);
    tb.wait_idle(20000, "poisoned key");
    expect_log(ERR_WRITE, old_row);

    // Leave a dirty row in the last set, so the clear waits for its write after the walk
    tb.update(Tenant, Table, dirty_row, random_payload(1'b0));
    tb.wait_idle(20000, "row in the last set");

    // Start the clear, and write back another row of the table after its walk
    tb.u_apb.write(RegPoisonClear, {23'h0, all, 2'b00, 6'(Table)});
    wait_walk_end(place);
    tb.u_mem.inject_write_error_once(row_addr(late_row), AXI_SLVERR);
    watch(late_row);
    tb.update(Tenant, Table, late_row, random_payload(1'b0));
    tb.wait_idle(20000, "update after the walk");
    tb.u_mem.write_latency_min = late_latency;
    tb.u_mem.write_latency_max = late_latency;
    tb.lookup(Tenant, Table, other_row);
    tb.wait_idle(20000, "evicting lookup");
    tb.u_apb.wait_done(place, 100000, "poison clear");
    done_cycle = cycle;
    repeat (1000) @(posedge tb.clk);
    if (!watch_id_valid || watch_b_cycle == 0) begin
      fail($sformatf("tb_poison_window: write of row %0d not seen on the port", late_row));
    end
    $display("tb_poison_window: late write AW at %0d, B at %0d, clear seen done by %0d",
             watch_aw_cycle, watch_b_cycle, done_cycle);

    // The key poisoned before the clear is lifted and reads memory's copy
    ref_model.poison_key(key_of(Table, old_row), 1'b0);
    ref_model.forget_row(row_addr(old_row));
    tb.lookup(Tenant, Table, old_row);

    // The key whose write failed after the walk stays poisoned
    ref_model.poison_key(key_of(Table, late_row), 1'b1);
    tb.lookup(Tenant, Table, late_row);
    tb.update(Tenant, Table, late_row, random_payload(1'b0));
    tb.lookup(Tenant, Table, late_row);
    tb.lookup(Tenant, Table, other_row);
    tb.wait_idle(20000, "after the clear");
    expect_log(ERR_WRITE, late_row);

    // A second clear lifts it, and the row reads memory's copy without the lost update
    tb.u_apb.poison_clear(Table, all, 200000);
    ref_model.poison_key(key_of(Table, late_row), 1'b0);
    ref_model.forget_row(row_addr(late_row));
    tb.lookup(Tenant, Table, late_row);
    tb.update(Tenant, Table, late_row, random_payload(1'b0));
    tb.lookup(Tenant, Table, late_row);
    tb.wait_idle(20000, "after the second clear");
  endtask

  initial begin
    tb.start("tb_poison_window", 2_000_000);
    tb.hosts_default();
    tb.default_tables();
    tb.u_mem.read_latency_min = 40;
    tb.u_mem.read_latency_max = 40;
    tb.u_mem.aw_ready_percent = 100;
    tb.u_mem.w_ready_percent = 100;
    tb.u_mem.ar_ready_percent = 100;

    // Place one row a set, so a second row of the set evicts the first
    tb.u_apb.set_way_mask(Tenant, 16'h0001);

    window_case(1'b0, 400, 400, 100);
    window_case(1'b1, 1200, 80, 400);

    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 400;
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
