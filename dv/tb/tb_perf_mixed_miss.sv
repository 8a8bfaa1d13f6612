// Read bandwidth of a mixed all-miss stream, half lookups and half updates, with dirty victims

module tb_perf_mixed_miss;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_miss_stream.svh"

  initial begin
    longint unsigned misses, wb_bytes;
    real             read_bandwidth;

    start_dirty("tb_perf_mixed_miss");

    // Misses alternating between lookups and updates over every tenant
    $display("tb_perf_mixed_miss: %0d misses over %0d tenants, half of them updates", Misses, tb.NumTenants);
    for (int index = 0; index < Misses; index++) begin
      if ((index / tb.NumTenants) % 2 == 0) begin
        tb.lookup(index % tb.NumTenants, index % tb.NumTenants, miss_row(index));
      end else begin
        tb.update(index % tb.NumTenants, index % tb.NumTenants, miss_row(index), random_payload(1'b0));
      end
    end
    tb.wait_idle(300000, "mixed miss stream");
    repeat (2000) @(posedge tb.clk);

    report_stream("mixed_miss", misses, wb_bytes, read_bandwidth);
    if (misses != Misses || wb_bytes != 256 * longint'(tb.u_mem.write_bursts - writes_before)) begin
      fail($sformatf("tb_perf_mixed_miss: counters show %0d misses and %0d write-back bytes", misses,
                     wb_bytes));
    end
    if (tb.u_mem.write_bursts - writes_before < Misses / 2) begin
      fail($sformatf("tb_perf_mixed_miss: %0d writes for %0d misses, fewer than one for each update",
                     tb.u_mem.write_bursts - writes_before, Misses));
    end
    if (read_bandwidth < 0.90) begin
      fail($sformatf("tb_perf_mixed_miss: read bandwidth %0.4f under 0.90", read_bandwidth));
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
