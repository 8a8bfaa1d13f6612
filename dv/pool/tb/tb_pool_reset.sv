// Reset of the engine and the row server together in mid-traffic

module tb_pool_reset;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam logic [63:0] Formats = 64'h0000_0000_0000_00F0;

  // Bags over tables 0 to 7, tables 4 to 7 in BF16
  task automatic traffic(input int bags, input int bag_base);
    for (int bag = 0; bag < bags; bag++) begin
      direction_e direction;
      int size, table_id;
      direction = tb.Training && $urandom_range(0, 1) ? DIR_BACKWARD : DIR_FORWARD;
      size = $urandom_range(0, 3) == 0 ? $urandom_range(10, 30) : $urandom_range(1, 6);
      table_id = $urandom_range(0, 7);
      if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b0), $urandom_range(0, 20));
      for (int index = 0; index < size; index++) begin
        int entry_table;
        entry_table = (table_id & 4) | $urandom_range(0, 3);
        tb.send_entry(tb.make_entry(
                      entry_table,
                      row_t'($urandom_range(
                          0, 40
                      )),
                      tb.random_weight(
                          1'b0
                      ),
                      direction,
                      $urandom_range(
                          0, 30
                      ) == 0,
                      bag_base + bag
                      ), index == size - 1, $urandom_range(0, 3) == 0 ? $urandom_range(1, 5) : 0);
      end
    end
  endtask

  // Reset when the traffic is well under way, with entries and an APB access offered in the first cycle after it
  task automatic reset_in_traffic(input int round, input int entries_first);
    longint unsigned start_count, taken_at_reset;
    logic [31:0] value;
    start_count = tb.idx_taken_count;
    wait (tb.idx_taken_count >= start_count + entries_first);
    repeat ($urandom_range(0, 40)) @(posedge tb.clk);
    $display(
        "tb_pool_reset: round %0d, reset at cycle %0d with %0d bags open, %0d requests at the row server",
        round, cycle, pool_ref.bags.size(), tb.u_server.done.size());
    tb.reset_assert($urandom_range(1, 6));
    taken_at_reset = tb.idx_taken_count;

    // Offer entries, a gradient row and an APB access in the first cycle after reset
    traffic(4, 16'h0F00 + 16 * round);
    fork
      tb.set_formats(Formats);
      tb.reset_release();
    join
    tb.reg_expect(PoolRegStatus, {
                  4'h0, tb.Training ? 4'(tb.PayCredits) : 4'h0, 8'(tb.ReqCredits), 15'h0, 1'b1},
                  32'h0FFF_FFFF);
    tb.reg_expect(PoolRegCtrl, '0);
    tb.reg_expect(PoolRegErrCount, '0);
    for (int counter = 0; counter < PoolNumCounters; counter++) begin
      tb.reg_read(tb.counter_reg(pool_counter_e'(counter)), value);
      if (value != 0)
        fail($sformatf("tb_pool_reset: counter %0d reads %0d after reset", counter, value));
    end
    if (tb.idx_taken_count != taken_at_reset) begin
      fail("tb_pool_reset: an entry was taken before CTRL.enable was set");
    end
    tb.enable(1'b1);
  endtask

  initial begin
    tb.start("tb_pool_reset", 3_000_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 400;
    tb.u_server.req_ready_percent = 80;
    tb.u_server.pay_ready_percent = 80;
    tb.out_ready_percent = 70;
    tb.set_formats(Formats);
    tb.enable(1'b1);

    for (int round = 0; round < 6; round++) begin
      traffic(60, 16'h1000 * (round + 1));
      reset_in_traffic(round, $urandom_range(20, 200));
      tb.wait_quiet(400000, $sformatf("traffic after reset %0d", round));
      tb.check_counters($sformatf("after reset %0d", round));
    end

    // A reset with nothing in flight, then one more run to the end
    tb.reset_all(3);
    tb.set_formats(Formats);
    tb.enable(1'b1);
    traffic(40, 16'h9000);
    tb.wait_quiet(400000, "final traffic");
    tb.check_counters("end");
    tb.check_idle_status("end");
    tb.finish();
  end

endmodule
