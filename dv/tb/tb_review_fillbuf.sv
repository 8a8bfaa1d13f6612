// Update misses with merged waiters at full rate

module tb_review_fillbuf;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  initial begin
    tb.setup("tb_review_fillbuf", 3_000_000);
    tb.u_mem.read_latency_min = 80;
    tb.u_mem.read_latency_max = 400;
    tb.u_mem.interleave = 1'b1;
    tb.u_mem.ar_ready_percent = 100;

    // Four requests to each new row, back to back, across four tenants
    for (int index = 0; index < 600; index++) begin
      int   tenant;
      row_t row;
      tenant = index % 4;
      row = row_t'(5000 + index);
      tb.update(tenant, tenant, row, random_payload(1'b0));
      tb.update(tenant, tenant, row, random_payload(1'b0));
      tb.lookup(tenant, tenant, row);
      tb.update(tenant, tenant, row, random_payload(1'b0));
    end
    tb.wait_idle(1_000_000, "update misses");
    $display("tb_review_fillbuf: %0d read bursts, %0d write bursts", tb.u_mem.read_bursts,
             tb.u_mem.write_bursts);

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
