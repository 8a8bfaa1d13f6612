// Lookups and updates of rows, hits, misses and merges

module tb_rows;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  // Directed sequence on one row: miss, hit, update hit, lookup of the result
  task automatic hit_and_miss(input int tenant, input row_t row);
    tb.lookup(tenant, tenant, row);
    tb.wait_idle(5000, "first lookup");
    tb.lookup(tenant, tenant, row);
    tb.wait_idle(5000, "lookup hit");
    tb.update(tenant, tenant, row, random_payload(1'b1));
    tb.wait_idle(5000, "update hit");
    tb.lookup(tenant, tenant, row);
    tb.update(tenant, tenant, row + 1, random_payload(1'b0));
    tb.wait_idle(5000, "update miss");
    tb.lookup(tenant, tenant, row + 1);
    tb.wait_idle(5000, "lookup after update miss");
  endtask

  // Back-to-back requests to one missing row, merged into its fill
  task automatic merges(input int tenant, input row_t row);
    tb.lookup(tenant, tenant, row);
    tb.update(tenant, tenant, row, random_payload(1'b0));
    tb.update(tenant, tenant, row, random_payload(1'b1));
    tb.lookup(tenant, tenant, row);
    tb.update(tenant, tenant, row, random_payload(1'b0));
    tb.lookup(tenant, tenant, row);
  endtask

  initial begin
    tb.start("tb_rows", 3_000_000);
    tb.hosts_default();
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
    tb.default_tables();

    $display("tb_rows: hits and misses, FP32 and BF16");
    hit_and_miss(0, 10);
    hit_and_miss(1, 20);

    $display("tb_rows: merges into pending misses");
    for (int index = 0; index < 8; index++) merges(index % 4, row_t'(100 + index));
    tb.wait_idle(20000, "merges");

    $display("tb_rows: random mix, four tenants, backpressure");
    tb.hosts_random();
    tb.random_traffic(3000, 4, 96, 40, 3);
    tb.wait_idle(2_000_000, "random mix");

    $display("tb_rows: flush all");
    tb.hosts_default();
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.random_traffic(400, 4, 96, 40, 0);
    tb.wait_idle(200000, "traffic after flush");
    tb.finish();
  end

endmodule
