// Output latency from the last response of a bag to its first output beat

module tb_pool_latency;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam int Limit = 16;

  int worst;
  int samples;

  // One bag at a time on an idle engine, its last request answered after the others
  task automatic measure(input direction_e direction, input int table_id, input int size,
                         input string what);
    longint unsigned first_serial;
    int latency;
    first_serial = tb.u_server.serial;
    if (size > 1) tb.u_server.extra_latency[first_serial+size-1] = 60;
    if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b0));
    for (int index = 0; index < size; index++) begin
      tb.send_entry(tb.make_entry(table_id, row_t'(index), 32'h3F80_0000, direction, 1'b0, samples),
                    index == size - 1);
    end
    tb.wait_quiet(5000, what);
    latency = int'(tb.out_first_valid_cycle - tb.rsp_last_beat_cycle);
    $display("tb_pool_latency: %s, %0d entries: %0d cycles", what, size, latency);
    if (latency > worst) worst = latency;
    samples++;
    repeat (10) @(posedge tb.clk);
  endtask

  initial begin
    tb.start("tb_pool_latency", 500_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 20;
    tb.set_formats(64'h2);
    tb.enable(1'b1);
    worst = 0;
    for (int round = 0; round < 4; round++) begin
      measure(DIR_FORWARD, 0, 1, "forward FP32");
      measure(DIR_FORWARD, 1, 1, "forward BF16");
      measure(DIR_FORWARD, 0, 4, "forward FP32");
      measure(DIR_FORWARD, 1, 4, "forward BF16");
      if (tb.Training) begin
        measure(DIR_BACKWARD, 0, 1, "backward FP32");
        measure(DIR_BACKWARD, 1, 3, "backward BF16");
      end
    end
    $display("MEASURE pool_output_latency_cycles=%0d limit=%0d samples=%0d", worst, Limit, samples);
    if (worst > Limit)
      fail($sformatf("tb_pool_latency: output latency %0d cycles over %0d", worst, Limit));
    tb.check_counters("end");
    tb.finish();
  end

endmodule
