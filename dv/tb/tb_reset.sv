// Reset in mid-traffic and a request in the first cycle after reset

module tb_reset;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.start("tb_reset", 3_000_000);
    tb.hosts_default();

    for (int round = 0; round < 3; round++) begin
      $display("tb_reset: round %0d, traffic then reset", round);
      tb.default_tables();
      tb.hosts_random();
      tb.random_traffic(600, tb.NumTenants, 200, 50, 1);
      repeat ($urandom_range(300, 3000)) @(posedge tb.clk);
      #0.5;

      // Reset drops every request in flight, HBM keeps what it had
      for (int tenant = 0; tenant < MaxTenants; tenant++) host_queue[tenant].delete();
      ref_model.reset_all();
      tb.lookup(round % tb.NumTenants, round % tb.NumTenants, row_t'(round));
      host_cfg[round % tb.NumTenants].offer_in_reset = 1'b1;
      tb.reset_block($urandom_range(2, 6));
      tb.hosts_default();

      // The request of the first cycle finds the table disabled by reset
      tb.wait_idle(20000, "first request after reset");
      tb.default_tables();
      tb.random_traffic(400, tb.NumTenants, 200, 50, 0);
      tb.wait_idle(1_000_000, "traffic after reset");
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
