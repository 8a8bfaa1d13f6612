// Bags of one entry on the output, forward and backward

module tb_pool_perf_bags;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam int Bags = 2000;
  localparam int Warmup = 100;
  localparam real Target = 4.0;

  // A run passes when the bags after the 100th take at most four cycles each: 1,900 bags in at most
  // 7,600 cycles from the last beat of the 100th bag to that of the 2,000th. The target is this rate
  // with no tolerance, so 7,601 cycles fail.
  localparam int TimedBags = Bags - Warmup;
  localparam longint unsigned TimedCycles = 4 * TimedBags;

  real worst;
  int  runs;
  int  runs_over;

  task automatic run(input direction_e direction, input string what);
    longint unsigned bags_before, first_cycle;
    real cycles_per_bag;
    bags_before = tb.out_bags;
    tb.idx_wait_cycles = 0;
    tb.grad_wait_cycles = 0;
    for (int bag = 0; bag < Bags; bag++) begin
      if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(
          tb.make_entry(
          bag % 2, row_t'($urandom_range(0, 4095)), tb.random_weight(1'b0), direction, 1'b0, bag),
          1'b1);
    end
    // Measure from the last beat of an early bag to the last beat of the last bag, leaving out the start
    wait (tb.out_bags >= bags_before + Warmup);
    first_cycle = tb.out_last_cycle;
    tb.wait_quiet(200000, what);
    cycles_per_bag = real'(tb.out_last_cycle - first_cycle) / real'(tb.out_bags - bags_before - Warmup);
    $display("MEASURE pool_bags_%s_cycles_per_bag=%0.4f target=%0.1f bags=%0d", what,
             cycles_per_bag, Target, tb.out_bags - bags_before - Warmup);
    $display("tb_pool_perf_bags: %s: index waited %0d cycles, gradient %0d cycles", what,
             tb.idx_wait_cycles, tb.grad_wait_cycles);
    if (cycles_per_bag > worst) worst = cycles_per_bag;
  endtask

  // One run at one row-server latency, or at a latency drawn per response from low to high. Tables,
  // rows and formats are drawn afresh, and every weight is 1.0.
  task automatic run_latency(input direction_e direction, input int low, input int high);
    string what;
    longint unsigned bags_before, first_cycle, cycles, bags, serial, allowed, late;
    what = direction == DIR_BACKWARD ? "backward" : "forward";
    what = low == high ? $sformatf("%s_latency%0d", what, low)
        : $sformatf("%s_latency%0dto%0d", what, low, high);

    // Draw the formats and set the latency
    tb.set_formats({$urandom(), $urandom()});
    tb.u_server.latency_min = low;
    tb.u_server.latency_max = high;

    // Give the 100th bag's response the longest latency of a random run, so that the later responses
    // come no later against their bags than that one
    serial = tb.u_server.serial;
    if (low != high) tb.u_server.fixed_latency[serial + Warmup - 1] = high;

    // Queue the bags
    bags_before = tb.out_bags;
    for (int bag = 0; bag < Bags; bag++) begin
      if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b0));
      tb.send_entry(tb.make_entry($urandom_range(0, 31), row_t'($urandom_range(0, 499)), 32'h3F80_0000,
                                  direction, 1'b0, bag), 1'b1);
    end

    // Time the last beats of the 100th and the last bag
    wait (tb.out_bags >= bags_before + Warmup);
    first_cycle = tb.out_last_cycle;
    tb.wait_quiet(200000, what);
    cycles = tb.out_last_cycle - first_cycle;
    bags = tb.out_bags - bags_before - Warmup;

    // Allow a random run the cycles by which a later response took longer from its credit return to
    // its last beat than the 100th bag's, which the response port's queue can add. No bag can leave
    // before its response.
    late = 0;
    for (longint unsigned later = serial + Warmup; later < serial + Bags; later++) begin
      if (tb.u_server.response_delay[later] > tb.u_server.response_delay[serial + Warmup - 1] + late)
        late = tb.u_server.response_delay[later] - tb.u_server.response_delay[serial + Warmup - 1];
    end
    allowed = low == high ? TimedCycles : TimedCycles + late;
    tb.u_server.response_delay.delete();

    $display("MEASURE pool_bags_%s_cycles_per_bag=%0.4f cycles=%0d bags=%0d allowed=%0d", what,
             real'(cycles) / real'(bags), cycles, bags, allowed);
    runs++;
    if (bags != TimedBags || cycles > allowed) begin
      runs_over++;
      fail($sformatf("tb_pool_perf_bags: %s: %0d bags in %0d cycles (%0.3f a bag), over %0d", what, bags,
                     cycles, real'(cycles) / real'(bags), allowed));
    end
  endtask

  // Sweep the row server's latency, counted from each credit return. Credits return as soon as the
  // row server may: a lookup's in the cycle after it is taken, and an update's in the cycle after its
  // last payload beat.
  task automatic sweep(input int first, input int last, input int step, input int low, input int high,
                       input int count);
    direction_e direction;
    direction = tb.Training ? DIR_BACKWARD : DIR_FORWARD;
    tb.u_server.latency_from_credit = 1'b1;
    tb.u_server.payload_credit_gap = 0;
    tb.u_server.credit_delay_min = 0;
    tb.u_server.credit_delay_max = 0;
    runs = 0;
    runs_over = 0;

    // Run fixed latencies. A step prime to four, such as three, still meets every phase of the
    // responses against the four-cycle pace of the bags.
    if (first > 0) begin
      $display("tb_pool_perf_bags: latencies %0d to %0d in steps of %0d", first, last, step);
      for (int latency = first; latency <= last; latency += step) run_latency(direction, latency, latency);
    end

    // Run latencies drawn per response
    if (count > 0) begin
      $display("tb_pool_perf_bags: %0d runs with latencies drawn from %0d to %0d", count, low, high);
      repeat (count) run_latency(direction, low, high);
    end

    $display("tb_pool_perf_bags: %0d of %0d runs over their cycles for %0d bags", runs_over, runs,
             TimedBags);
  endtask

  initial begin
    string sweep_range, random_range;
    int first, last, step, low, high, count;

    // Read +latency_sweep=FIRST:LAST[:STEP] and +latency_random=LOW:HIGH[:RUNS]
    first = 0;
    step = 1;
    count = 0;
    if ($value$plusargs("latency_sweep=%s", sweep_range) &&
        ($sscanf(sweep_range, "%d:%d:%d", first, last, step) < 2 || first < 1 || step < 1))
      $fatal(1, "tb_pool_perf_bags: +latency_sweep=%s is not FIRST:LAST[:STEP]", sweep_range);
    if ($value$plusargs("latency_random=%s", random_range)) begin
      count = 1;
      if ($sscanf(random_range, "%d:%d:%d", low, high, count) < 2 || low < 1 || high <= low)
        $fatal(1, "tb_pool_perf_bags: +latency_random=%s is not LOW:HIGH[:RUNS]", random_range);
    end

    if (first > 0 || count > 0) begin
      // Allow each run about twice its cycles
      tb.start("tb_pool_perf_bags", 20_000 * (2 + (first > 0 ? (last - first) / step + 1 : 0) + count));
      tb.enable(1'b1);
      sweep(first, last, step, low, high, count);
    end else begin
      tb.start("tb_pool_perf_bags", 1_000_000);
      tb.u_server.latency_min = 20;
      tb.u_server.latency_max = 20;
      tb.set_formats(64'h2);
      tb.enable(1'b1);
      worst = 0.0;
      run(DIR_FORWARD, "forward");
      if (tb.Training) run(DIR_BACKWARD, "backward");
      if (worst > Target)
        fail($sformatf("tb_pool_perf_bags: %0.3f cycles a bag, over %0.1f", worst, Target));
    end
    tb.check_counters("end");
    tb.finish();
  end

endmodule
