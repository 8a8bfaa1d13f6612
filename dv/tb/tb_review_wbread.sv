// Read of a row whose write-back awaits B, after a fill from the write-back buffer

module tb_review_wbread;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.setup("tb_review_wbread", 3_000_000, 1 << 24);

    // Tenant 0 allocates into way 0 only, and B comes back late
    tb.u_apb.set_way_mask(0, 16'h0001);
    tb.u_mem.write_latency_min = 300;
    tb.u_mem.write_latency_max = 400;
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 200;

    for (int index = 0; index < 24; index++) begin
      int   set;
      row_t row_k, row_x;
      set = (index * 11 + 3) % tb.NumSets;
      row_k = tb.row_in_set(0, set, 2000);
      row_x = tb.row_in_set(0, set, row_k + 1);
      $display("tb_review_wbread: round %0d, set %0d, rows %0d and %0d", index, set, row_k, row_x);

      // Make K dirty, then evict it with a lookup of X
      tb.update(0, 0, row_k, random_payload(1'b0));
      tb.wait_idle(5000, "dirty K");
      tb.lookup(0, 0, row_x);
      tb.wait_idle(5000, "evicting lookup");

      // Read K back from the write-back buffer, then again from HBM
      tb.lookup(0, 0, row_k, $urandom_range(0, 40));
      tb.wait_idle(5000, "lookup of K");
      tb.lookup(0, 0, row_k, $urandom_range(0, 40));
      tb.update(0, 0, row_k, random_payload(1'b0));
      tb.lookup(0, 0, row_k);
      tb.wait_idle(5000, "second lookup of K");
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
