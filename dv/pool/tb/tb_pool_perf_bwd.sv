// Payload-port use of backward bags

module tb_pool_perf_bwd;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam int Updates = 20000;
  localparam real Target = 0.95;

  initial begin
    int latency, updates, bags;
    real use_fraction;
    latency = 20;
    void'($value$plusargs("latency=%d", latency));
    tb.start("tb_pool_perf_bwd", 2_000_000);
    tb.u_server.latency_min = latency;
    tb.u_server.latency_max = latency;
    tb.set_formats(64'h2);
    tb.enable(1'b1);

    // Bags of 1 to 64 updates, FP32 and BF16 mixed, each with its gradient row
    updates = 0;
    bags = 0;
    while (updates < Updates) begin
      int size, table_id;
      size = $urandom_range(1, 64);
      if (updates + size > Updates) size = Updates - updates;
      table_id = $urandom_range(0, 1);
      tb.send_grad(tb.random_row(1'b0));
      for (int index = 0; index < size; index++) begin
        tb.send_entry(tb.make_entry(
                      table_id,
                      row_t'($urandom_range(
                          0, 4095
                      )),
                      tb.random_weight(
                          1'b0
                      ),
                      DIR_BACKWARD,
                      1'b0,
                      bags
                      ), index == size - 1);
      end
      updates += size;
      bags++;
    end
    $display("tb_pool_perf_bwd: %0d updates in %0d bags, row server latency %0d cycles", updates,
             bags, latency);
    tb.wait_quiet(1_000_000, "backward stream");
    use_fraction = real'(tb.u_server.pay_beats) / real'(tb.u_server.pay_last_cycle - tb.u_server.pay_first_cycle + 1);
    $display("MEASURE pool_bwd_pay_use=%0.4f target=%0.2f updates=%0d", use_fraction, Target,
             updates);
    if (use_fraction < Target)
      fail($sformatf("tb_pool_perf_bwd: payload-port use %0.4f under %0.2f", use_fraction, Target));
    tb.check_counters("end");
    tb.finish();
  end

endmodule
