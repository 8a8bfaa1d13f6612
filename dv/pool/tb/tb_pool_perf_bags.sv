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

  real worst;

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

  initial begin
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
    tb.check_counters("end");
    tb.finish();
  end

endmodule
