// Unloaded hit latency and all-hit response port utilisation

module tb_perf_hit;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int LatencyLimit = 12;
  localparam int Lookups = 20000;
  localparam int HotRows = 64;

  `BZT_HARNESS

  longint unsigned worst;
  real utilisation;

  initial begin
    tb.setup("tb_perf_hit", 400_000);
    tb.u_mem.read_latency_min = 150;
    tb.u_mem.read_latency_max = 150;

    // Bring the rows in
    for (int row = 0; row < HotRows; row++) tb.lookup(0, 0, row_t'(row));
    tb.wait_idle(50000, "fill");
    repeat (500) @(posedge tb.clk);

    // Unloaded hits, one at a time
    worst = 0;
    for (int row = 0; row < 16; row++) begin
      ref_model.latency_max = 0;
      tb.lookup(0, 0, row_t'(row));
      tb.wait_idle(2000, "unloaded hit");
      repeat (20) @(posedge tb.clk);
      if (ref_model.latency_max > worst) worst = ref_model.latency_max;
    end
    $display("MEASURE hit_latency_cycles=%0d limit=%0d", worst, LatencyLimit);
    if (worst > LatencyLimit) fail($sformatf("tb_perf_hit: hit latency %0d cycles over %0d", worst, LatencyLimit));

    // All-hit stream
    $display("tb_perf_hit: %0d lookups over %0d resident rows", Lookups, HotRows);
    tb.u_port.beats_taken = 0;
    for (int index = 0; index < Lookups; index++) tb.lookup(0, 0, row_t'(index % HotRows));
    tb.wait_idle(300000, "all-hit stream");
    utilisation = real'(tb.u_port.beats_taken) /
                  real'(tb.u_port.last_beat_cycle - tb.u_port.first_beat_cycle + 1);
    $display("MEASURE hit_port_utilisation=%0.4f target=0.95", utilisation);
    if (utilisation < 0.95) fail($sformatf("tb_perf_hit: port utilisation %0.4f under 0.95", utilisation));
    tb.finish();
  end

endmodule
