// W channel use on a stream of back-to-back write-backs

module tb_perf_writeback;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int BacklogRows = 16;
  localparam int BacklogCycles = 3000;

  `BZT_HARNESS

  bit              measuring;
  longint unsigned w_beats;
  longint unsigned first_w_cycle;
  longint unsigned last_w_cycle;
  longint unsigned gap_cycles;
  bit              last_was_wlast;

  // Count W beats, and the idle cycles between a last beat and the next first beat
  always @(posedge tb.clk) begin
    if (measuring && tb.wvalid && tb.wready) begin
      if (w_beats == 0) first_w_cycle = cycle;
      else if (last_was_wlast) gap_cycles += cycle - last_w_cycle - 1;
      last_w_cycle = cycle;
      last_was_wlast = tb.wlast;
      w_beats++;
    end
  end

  task automatic start_measure();
    w_beats = 0;
    gap_cycles = 0;
    last_was_wlast = 1'b0;
    measuring = 1'b1;
  endtask

  // Hold W while a flush fills the write-back buffer, release it, and report W use until the flush is done
  task automatic measure_flush(input maint_scope_e scope, input int table_id, input int place, input int rows,
                               input string name);
    longint unsigned writes_before, writes;
    real             w_use;
    tb.u_mem.w_ready_percent = 0;
    writes_before = tb.u_mem.write_bursts;
    tb.u_apb.write(RegMaintCmd, {13'h0, 3'(table_id), 2'b00, 6'(table_id), 4'h0, scope, MAINT_FLUSH});
    repeat (BacklogCycles) @(posedge tb.clk);
    $display("tb_perf_writeback: %s, W released at cycle %0d", name, cycle);
    start_measure();
    tb.u_mem.w_ready_percent = 100;
    tb.u_apb.wait_done(place, 200000, name);
    measuring = 1'b0;
    writes = tb.u_mem.write_bursts - writes_before;
    w_use = w_beats == 0 ? 0.0 : real'(w_beats) / real'(last_w_cycle - first_w_cycle + 1);
    $display("tb_perf_writeback: %s, %0d writes, %0d W beats from cycle %0d to %0d, %0d idle cycles between writes",
             name, writes, w_beats, first_w_cycle, last_w_cycle, gap_cycles);
    $display("MEASURE writeback_w_use_%s=%0.4f", name, w_use);
    if (writes != longint'(rows) || w_beats != 4 * longint'(rows)) begin
      fail($sformatf("tb_perf_writeback: %s, %0d writes and %0d W beats for %0d dirty rows", name, writes,
                     w_beats, rows));
    end
  endtask

  initial begin
    int placed;

    tb.setup("tb_perf_writeback", 600_000, 1 << 20);
    tb.fixed_memory(150, 1'b1, 1'b1);

    // As many dirty rows as the write-back buffer holds, spread over the tenants so that every
    // tenant stays within its share of the buffer
    for (int index = 0; index < BacklogRows; index++) begin
      tb.update(index % tb.NumTenants, index % tb.NumTenants, row_t'(index / tb.NumTenants),
                random_payload(1'b0));
    end
    tb.wait_idle(20000, "dirty rows");
    measure_flush(SCOPE_ALL, 0, MaintPlaceAll, BacklogRows, "backlog");
    if (gap_cycles != 0) begin
      fail($sformatf("tb_perf_writeback: %0d idle W cycles between queued writes", gap_cycles));
    end

    // Every way of every set dirty, then a flush of everything
    tb.fill_every_way(tb.NumTenants, placed);
    measure_flush(SCOPE_ALL, 0, MaintPlaceAll, placed, "flush");

    void'(ref_model.check_image("after flush"));
    tb.finish();
  end

endmodule
