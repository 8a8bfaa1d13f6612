// Update-miss read and write bandwidth with dirty victims against a fixed 150-cycle memory

module tb_perf_update_miss;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_miss_stream.svh"

  initial begin
    longint unsigned misses, wb_bytes, wait_start;
    real             read_bandwidth;

    start_dirty("tb_perf_update_miss");

    // Update misses, each writing back one dirty row, its victim or itself
    $display("tb_perf_update_miss: %0d update misses over %0d tenants", Misses, tb.NumTenants);
    for (int index = 0; index < Misses; index++) begin
      tb.update(index % tb.NumTenants, index % tb.NumTenants, miss_row(index), random_payload(1'b0));
    end
    tb.wait_idle(300000, "update-miss stream");

    // Let the last write-backs reach memory
    wait_start = cycle;
    while (tb.u_mem.write_bursts - writes_before < Misses && cycle - wait_start < 20000) @(posedge tb.clk);
    repeat (200) @(posedge tb.clk);

    report_stream("update_miss", misses, wb_bytes, read_bandwidth);
    if (tb.u_mem.write_bursts - writes_before != Misses || w_beats != 4 * Misses) begin
      fail($sformatf("tb_perf_update_miss: %0d writes and %0d W beats for %0d misses with dirty victims",
                     tb.u_mem.write_bursts - writes_before, w_beats, Misses));
    end
    if (misses != Misses || wb_bytes != 256 * longint'(Misses)) begin
      fail($sformatf("tb_perf_update_miss: counters show %0d misses and %0d write-back bytes", misses,
                     wb_bytes));
    end
    if (read_bandwidth < 0.90) begin
      fail($sformatf("tb_perf_update_miss: read bandwidth %0.4f under 0.90", read_bandwidth));
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
