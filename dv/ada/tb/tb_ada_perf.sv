// Payload-port rate, update hold time and latencies of the Adagrad engine

module tb_ada_perf;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ada_tb_pkg::*;

  `BZT_ADA_HARNESS

  localparam int Updates = 20000;
  localparam real UseTarget = 0.95;
  // A row held for at most 150 cycles, from admission until its payload leaves
  localparam int HoldTarget = 152;
  localparam int Samples = 64;
  localparam int RegionRows = 4096;
  localparam string ZipfRows = "dv/tests/cases/ada/ada_zipf_rows.txt";

  // Two stepped tables, FP32 and BF16, row server at the cache's credits and
  // a fixed 20-cycle latency, host at full rate
  task automatic setup();
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 20;
    tb.u_host.payload_ahead = 2;
    tb.set_lr(32'h3C23_D70A);
    tb.set_eps(32'h322B_CC77);
    tb.set_table(0, 1'b1, FMT_FP32, 0, RegionRows);
    tb.set_table(1, 1'b1, FMT_BF16, RegionRows, RegionRows);
    tb.state_init(0, 32'h3DCC_CCCD);
    tb.state_init(1, 32'h3DCC_CCCD);
    tb.enable(1'b1);
  endtask

  // Every cycle from the first payload beat to the last one should carry a beat
  task automatic report_rate(input string name, input int updates);
    real use_fraction;
    use_fraction = real'(tb.row_pay_beats) /
        real'(tb.row_pay_last_cycle - tb.row_pay_first_cycle + 1);
    $display("tb_ada_perf: %0d payload beats in %0d cycles, %0d row request stall cycles",
             tb.row_pay_beats, tb.row_pay_last_cycle - tb.row_pay_first_cycle + 1, tb.row_stalls);
    $display("MEASURE %s_pay_use=%0.4f target=%0.2f updates=%0d", name, use_fraction, UseTarget,
             updates);
    $display("MEASURE %s_hold_max=%0d target=%0d updates=%0d", name, tb.hold_max, HoldTarget,
             tb.hold_count);
    $display("MEASURE %s_row_held_max=%0d rework_limit=%0d", name, tb.row_hold_max,
             HoldCyclesRework);
    if (use_fraction < UseTarget)
      fail($sformatf("tb_ada_perf: payload-port use %0.4f under %0.2f", use_fraction, UseTarget));
    if (tb.row_hold_max > HoldCyclesRework)
      fail($sformatf("tb_ada_perf: a row held %0d cycles from admission to its last payload beat, over %0d",
                     tb.row_hold_max, HoldCyclesRework));
    if (tb.hold_max > HoldTarget)
      fail($sformatf("tb_ada_perf: an update left %0d cycles after its payload credit, over %0d",
                     tb.hold_max, HoldTarget));
  endtask

  task automatic zipf_updates();
    int handle, table_id, row, count;
    string line;
    handle = $fopen(ZipfRows, "r");
    if (handle == 0) begin
      fail($sformatf("tb_ada_perf: cannot open %s", ZipfRows));
      return;
    end
    count = 0;
    while ($fgets(line, handle) != 0) begin
      if (line.len() < 3 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%d %d", table_id, row) != 2) begin
        fail($sformatf("tb_ada_perf: %s: cannot read '%s'", ZipfRows, line));
        break;
      end
      tb.update(table_id, row_t'(row), tb.random_grad(table_id ? FMT_BF16 : FMT_FP32));
      count++;
    end
    $fclose(handle);
    if (count != Updates) fail($sformatf("tb_ada_perf: %0d updates in %s, expected %0d", count,
                                         ZipfRows, Updates));
    $display("tb_ada_perf: %0d stepped updates from %s, FP32 and BF16 mixed", count, ZipfRows);
    tb.wait_quiet(2_000_000, "Zipf updates");
    report_rate("ada_update", count);
  endtask

  task automatic hot_updates();
    for (int index = 0; index < Updates; index++) tb.update(0, 5, tb.random_grad(FMT_FP32));
    $display("tb_ada_perf: %0d stepped updates of one FP32 row", Updates);
    tb.wait_quiet(2_000_000, "updates of one row");
    report_rate("ada_hot", Updates);
  endtask

  // Lone lookups on an idle engine, from the host request port to the row request port
  task automatic lookup_latency();
    int worst, total;
    worst = 0;
    total = 0;
    for (int sample = 0; sample < Samples; sample++) begin
      longint unsigned requests;
      int latency;
      repeat ($urandom_range(0, 7)) @(posedge tb.clk);
      requests = tb.row_requests;
      tb.lookup(sample % 2, row_t'(sample));
      while (tb.row_requests == requests) @(posedge tb.clk);
      latency = int'(tb.row_req_present_cycle - tb.last_req_present_cycle);
      total += latency;
      if (latency > worst) worst = latency;
      tb.wait_quiet(5000, "lookup");
    end
    $display("MEASURE ada_lookup_latency_max=%0d mean=%0.2f target=%0d samples=%0d", worst,
             real'(total) / Samples, LookupLatencyLimit, Samples);
    if (worst > LookupLatencyLimit)
      fail($sformatf("tb_ada_perf: lookup latency %0d cycles, over %0d", worst, LookupLatencyLimit));
  endtask

  // Lone updates with every credit held, from the last beat of the payload to the row request port
  task automatic update_latency();
    int worst, total;
    worst = 0;
    total = 0;
    tb.u_host.payload_ahead = 0;
    for (int sample = 0; sample < Samples; sample++) begin
      longint unsigned requests;
      int latency;
      repeat ($urandom_range(0, 7)) @(posedge tb.clk);
      requests = tb.row_requests;
      tb.update(sample % 2, row_t'(sample), tb.random_grad(sample % 2 ? FMT_BF16 : FMT_FP32));
      while (tb.row_requests == requests) @(posedge tb.clk);
      latency = int'(tb.row_req_present_cycle - tb.last_row_end_cycle);
      total += latency;
      if (latency > worst) worst = latency;
      tb.wait_quiet(5000, "update");
    end
    $display("MEASURE ada_update_latency_max=%0d mean=%0.2f target=%0d samples=%0d", worst,
             real'(total) / Samples, UpdateLatencyLimit, Samples);
    if (worst > UpdateLatencyLimit)
      fail($sformatf("tb_ada_perf: update latency %0d cycles, over %0d", worst, UpdateLatencyLimit));
  endtask

  initial begin
    string measure;
    if (!$value$plusargs("measure=%s", measure)) measure = "update";
    tb.start("tb_ada_perf", 2_000_000);
    $display("tb_ada_perf: measure %s", measure);
    setup();
    case (measure)
      "update": zipf_updates();
      "hot": hot_updates();
      "lookup": lookup_latency();
      "latency": update_latency();
      default: fail($sformatf("tb_ada_perf: no measure %s", measure));
    endcase
    tb.check_registers("end");
    tb.finish();
  end

endmodule
