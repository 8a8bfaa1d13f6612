// Update of a reserved victim around its MSHR's retirement

module tb_review_victim;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.setup("tb_review_victim", 1_000_000, 1 << 24);

    // Update of a reserved victim around its MSHR's retirement. Tenant 2 allocates
    // into way 0 only, so a second lookup of B evicts A, which then takes an update.
    $display("tb_review_victim: update of the reserved victim near retirement");
    tb.u_apb.set_way_mask(2, 16'h0001);
    tb.u_mem.read_latency_min = 100;
    tb.u_mem.read_latency_max = 100;
    for (int delay = 80; delay <= 160; delay += 4) begin
      int   set;
      row_t row_a, row_b;
      set = (delay * 7) % tb.NumSets;
      row_a = tb.row_in_set(2, set, 1000);
      row_b = tb.row_in_set(2, set, row_a + 1);
      $display("tb_review_victim: delay %0d, cycle %0d, set %0d, A row %0d, B row %0d", delay, cycle, set,
               row_a, row_b);
      tb.lookup(2, 2, row_a);
      tb.wait_idle(5000, "victim resident");
      tb.lookup(2, 2, row_b);
      tb.wait_idle(5000, "first lookup of B");
      repeat (50) @(posedge tb.clk);
      tb.lookup(2, 2, row_b);
      tb.update(2, 2, row_a, random_payload(1'b0), delay);
      tb.lookup(2, 2, row_a);
      tb.update(2, 2, row_a, random_payload(1'b0));
      tb.lookup(2, 2, row_a);
      tb.wait_idle(5000, "update of the victim");
      tb.lookup(2, 2, row_a);
      tb.lookup(2, 2, row_b);
      tb.wait_idle(5000, "lookups after");
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
