// Update of a row whose write-back is in flight, then a read

module tb_corner_wb_update;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

`include "bzt_aw_count.svh"

  initial begin
    int round;
    tb.setup("tb_corner_wb_update", 4_000_000, 1 << 20);

    // Tenant 0 allocates into way 0 only, reads take 100 cycles and B comes back late
    tb.u_apb.set_way_mask(0, 16'h0001);
    tb.u_mem.read_latency_min = 100;
    tb.u_mem.read_latency_max = 100;
    tb.u_mem.write_latency_min = 250;
    tb.u_mem.write_latency_max = 350;
    tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_ALL, 0, 0, 200000);

    // Sweep the update from before the eviction to after the B of the write-back
    round = 0;
    for (int delay = 0; delay <= 640; delay += 8) begin
      row_t row, other;
      int set;
      row = row_t'(3000 + 16 * round);
      set = tb.set_of(0, row);
      other = tb.row_in_set(0, set, row_t'(200000 + 1000 * round));
      if (round % 8 == 0) $display("tb_corner_wb_update: round %0d, update %0d cycles after the evicting lookup",
                                   round, delay);
      tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 0, 0, 100000);

      // Raise the other row's estimate above anything the swept row reaches in its round
      tb.u_apb.set_way_mask(0, 16'h0000);
      repeat (4) tb.lookup(0, 0, other);
      tb.wait_idle(20000, "estimate of the other row");
      tb.u_apb.set_way_mask(0, 16'h0001);

      // Make the row dirty, then evict it with a lookup of another row of its set
      tb.update(0, 0, row, random_payload(1'b0));
      tb.wait_idle(20000, "dirty row");
      repeat (100) @(posedge tb.clk);
      tb.lookup(0, 0, other);

      // Update the row while its write is in flight, then read it at once and later
      tb.update(0, 0, row, random_payload(1'b0), delay);
      tb.lookup(0, 0, row);
      if (round % 2 == 1) tb.update(0, 0, row, random_payload(1'b0));
      tb.lookup(0, 0, row, $urandom_range(0, 300));
      tb.wait_idle(50000, "update across the write-back");
      repeat (200) @(posedge tb.clk);
      if (writes_to(0, row) == 0) fail($sformatf("tb_corner_wb_update: row %0d was never written back", row));
      round++;
    end

    // The same with random latencies
    $display("tb_corner_wb_update: random latencies");
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 400;
    for (int index = 0; index < 40; index++) begin
      row_t row, other;
      row = row_t'(5000 + index);
      other = tb.row_in_set(0, tb.set_of(0, row), row_t'(300000 + 1000 * index));
      tb.update(0, 0, row, random_payload(1'b0));
      tb.wait_idle(20000, "dirty row");
      tb.lookup(0, 0, other);
      tb.update(0, 0, row, random_payload(1'b0), $urandom_range(0, 400));
      tb.lookup(0, 0, row);
    end
    tb.wait_idle(200000, "random rounds");

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
