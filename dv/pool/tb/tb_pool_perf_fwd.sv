// Response-port use of forward bags at a fixed row-server latency

module tb_pool_perf_fwd;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam int Rows = 20000;
  localparam real Target = 0.95;

  initial begin
    int latency, rows, bags;
    real use_fraction;
    longint unsigned beats_before;
    latency = 20;
    void'($value$plusargs("latency=%d", latency));
    tb.start("tb_pool_perf_fwd", 2_000_000);
    tb.u_server.latency_min = latency;
    tb.u_server.latency_max = latency;
    tb.set_formats(64'h2);
    tb.enable(1'b1);

    // Bags of 1 to 64 entries, FP32 and BF16 mixed, sent back to back
    rows = 0;
    bags = 0;
    while (rows < Rows) begin
      int size, table_id;
      size = $urandom_range(1, 64);
      if (rows + size > Rows) size = Rows - rows;
      table_id = $urandom_range(0, 1);
      for (int index = 0; index < size; index++) begin
        tb.send_entry(tb.make_entry(
                      table_id,
                      row_t'($urandom_range(
                          0, 4095
                      )),
                      tb.random_weight(
                          1'b0
                      ),
                      DIR_FORWARD,
                      1'b0,
                      bags
                      ), index == size - 1);
      end
      rows += size;
      bags++;
    end
    $display("tb_pool_perf_fwd: %0d rows in %0d bags, row server latency %0d cycles", rows, bags,
             latency);
    beats_before = tb.u_server.rsp_beats;
    tb.wait_quiet(1_000_000, "forward stream");
    use_fraction = real'(tb.u_server.rsp_beats - beats_before) /
                   real'(tb.u_server.rsp_last_cycle - tb.u_server.rsp_first_cycle + 1);
    $display("MEASURE pool_fwd_rsp_use_latency%0d=%0.4f target=%0.2f rows=%0d", latency,
             use_fraction, Target, rows);
    if (use_fraction < Target) begin
      fail($sformatf(
           "tb_pool_perf_fwd: response-port use %0.4f under %0.2f at latency %0d",
           use_fraction,
           Target,
           latency
           ));
    end
    tb.check_counters("end");
    tb.finish();
  end

endmodule
