// Canonical NaN and special operands through the whole engine

module tb_pool_review_p5_engine;
  `include "pool_review_env.svh"

  localparam longint WatchdogCycles = 2000000;
  localparam int unsigned Bags = 300;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_review_p5_engine: watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Output words that are NaN, each compared bit for bit with the model
  int nan_words = 0;
  always @(posedge clk) begin
    if (rst_n && out_tvalid && out_tready) begin
      for (int half = 0; half < DataW / 16; half++) begin
        if (out_tdata[half*16+7+:8] == 8'hFF && out_tdata[half*16+:7] != '0) nan_words++;
      end
    end
  end

  initial begin
    start_env();
    special_values = 1'b1;
    configure({$urandom(), $urandom()}, tenant_t'($urandom_range(NumTenants - 1)));

    $display("tb_pool_review_p5_engine: %0d bags with infinities, zeros, NaN and subnormals", Bags);
    for (int index = 0; index < Bags; index++) begin
      send_plain_bag($urandom_range(1, 8), (Training && $urandom_range(1
                     ) == 0) ? DIR_BACKWARD : DIR_FORWARD, format_e'($urandom_range(1)));
    end
    wait_done("special values", 400000);

    summary("tb_pool_review_p5_engine");
    $display("tb_pool_review_p5_engine: %0d NaN half-words on the output", nan_words);
    if (nan_words < 100) report_error("too few NaN outputs");
    if (errors == 0) $display("tb_pool_review_p5_engine: PASS");
    else $fatal(1, "tb_pool_review_p5_engine: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
