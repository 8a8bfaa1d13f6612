// All-miss read bandwidth against a fixed 150-cycle memory

module tb_perf_miss;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int Misses = 6000;

  `BZT_HARNESS

  real bandwidth;

  initial begin
    tb.setup("tb_perf_miss", 400_000, 1 << 20);
    tb.fixed_memory(150, 1'b0, 1'b0);

    // Distinct rows from every tenant, none seen twice
    for (int index = 0; index < Misses; index++) begin
      tb.lookup(index % tb.NumTenants, index % tb.NumTenants, row_t'(index / tb.NumTenants));
    end
    tb.wait_idle(300000, "all-miss stream");
    bandwidth = real'(tb.u_mem.read_beats) / real'(tb.u_mem.last_r_cycle - tb.u_mem.first_ar_cycle + 1);
    $display("tb_perf_miss: %0d bursts, %0d beats from cycle %0d to %0d", tb.u_mem.read_bursts,
             tb.u_mem.read_beats, tb.u_mem.first_ar_cycle, tb.u_mem.last_r_cycle);
    $display("MEASURE miss_read_bandwidth=%0.4f target=0.90", bandwidth);
    if (tb.u_mem.read_bursts != Misses) fail($sformatf("tb_perf_miss: %0d reads for %0d misses",
                                                      tb.u_mem.read_bursts, Misses));
    if (bandwidth < 0.90) fail($sformatf("tb_perf_miss: read bandwidth %0.4f under 0.90", bandwidth));
    tb.finish();
  end

endmodule
