// Gradient rows before, between and after the entries of their bags

module tb_pool_review_p1;
  `include "pool_review_env.svh"

  localparam longint WatchdogCycles = 4000000;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_review_p1: watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Backward bags longer than the intake queue, with forward bags between
  task automatic queue_bags(int count, int min_length, int max_length);
    for (int index = 0; index < count; index++) begin
      send_plain_bag($urandom_range(min_length, max_length), ($urandom_range(3
                     ) == 0) ? DIR_FORWARD : DIR_BACKWARD, format_e'($urandom_range(1)));
    end
  endtask

  initial begin
    start_env();
    configure({$urandom(), $urandom()}, tenant_t'($urandom_range(NumTenants - 1)));

    // Rows after their entries: the gradient source starts late
    $display("tb_pool_review_p1: gradient rows after the entries of their bags");
    grad_hold_until = int'(cycle) + 3000;
    queue_bags(8, IntakeDepth + 1, 48);
    wait_done("rows after entries", 200000);

    // Rows before their entries: the index source starts late
    $display("tb_pool_review_p1: gradient rows before the entries of their bags");
    idx_hold_until = int'(cycle) + 2000;
    queue_bags(8, IntakeDepth + 1, 48);
    wait_done("rows before entries", 200000);

    // Rows between the entries: both sources held for short random times
    $display("tb_pool_review_p1: gradient rows between the entries of their bags");
    for (int round = 0; round < 10; round++) begin
      grad_hold_until = int'(cycle) + $urandom_range(0, 300);
      idx_hold_until  = int'(cycle) + $urandom_range(0, 300);
      queue_bags(3, 1, 64);
      wait_done("rows between entries", 200000);
    end

    // Random delays on both ports, slow and fast row server
    $display("tb_pool_review_p1: random delays on both ports");
    idx_gap_percent   = 50;
    grad_gap_percent  = 80;
    out_ready_percent = 50;
    queue_bags(30, 1, 64);
    wait_done("random delays", 400000);
    idx_gap_percent  = 5;
    grad_gap_percent = 95;
    min_latency      = 200;
    max_latency      = 400;
    queue_bags(20, IntakeDepth + 1, 64);
    wait_done("slow gradient source and row server", 400000);

    summary("tb_pool_review_p1");
    if (backward_bags < 40 || grad_rows_sent != backward_bags)
      report_error("too few backward bags");
    if (errors == 0) $display("tb_pool_review_p1: PASS");
    else $fatal(1, "tb_pool_review_p1: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
