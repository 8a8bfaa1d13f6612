// Lookups on the inference top

module tb_infer_lookup;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.start("tb_infer_lookup", 2_000_000);
    tb.hosts_default();
    tb.default_tables(2000);

    // Miss then hit on each tenant
    for (int tenant = 0; tenant < tb.NumTenants; tenant++) begin
      tb.lookup(tenant, tenant, 5);
      tb.lookup(tenant, tenant, 5);
      tb.wait_idle(5000, "miss then merge");
      tb.lookup(tenant, tenant, 5);
      tb.wait_idle(5000, "hit");
    end

    // Decode errors
    tb.lookup(0, 1, 0);
    tb.lookup(0, 0, 2000);
    tb.lookup(0, 50, 0);
    tb.wait_idle(5000, "decode errors");

    // Random lookups with backpressure and a fill error range
    tb.u_mem.add_error_range(tb.table_base(2) + 100 * 256, tb.table_base(2) + 101 * 256 - 1, AXI_SLVERR, 1'b0);
    begin
      key_t key;
      key.table_id = 2;
      key.row = 100;
      ref_model.poison_key(key, 1'b1);
    end
    tb.hosts_random();
    tb.random_traffic(4000, tb.NumTenants, 400, 0, 2);
    tb.wait_idle(1_500_000, "random lookups");
    tb.finish();
  end

endmodule
