// Register slice test: order, no loss or duplication, stable stalled output
// and one transfer a cycle

module tb_reg_slice;

  localparam int unsigned Width = 16;
  localparam int unsigned Cycles = 20000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;

  logic [Width-1:0] expected[$];
  int               errors = 0;
  int               taken = 0;
  int               given = 0;
  int               in_percent;
  int               out_percent;
  bit               stalled;
  logic [Width-1:0] stalled_data;

  bzt_reg_slice #(
    .Width(Width)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data)
  );

  always #5 clk = ~clk;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      $error("tb_reg_slice: %s", message);
      errors++;
    end
  endtask

  // Run a phase at the given valid and ready rates; return the transfers given out
  task automatic phase(input int cycles, input int valid_percent, input int ready_percent);
    in_percent = valid_percent;
    out_percent = ready_percent;
    repeat (cycles) begin
      @(negedge clk);
      // A producer holds its offer until taken, a consumer may drop ready at any time
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(1, 100) <= in_percent);
        in_data = Width'($urandom());
      end
      out_ready = ($urandom_range(1, 100) <= out_percent);
      @(posedge clk);
      if (stalled) check(out_valid && out_data == stalled_data, "stalled output changed or dropped");
      check(in_ready == (expected.size() < 2), "ready not equal to room in the skid entry");
      check(out_valid == (expected.size() > 0), "output valid not equal to a held transfer");
      stalled = out_valid && !out_ready;
      stalled_data = out_data;
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        taken++;
      end
      if (out_valid && out_ready) begin
        given++;
        if (expected.size() == 0) check(1'b0, "output with nothing taken in");
        else check(out_data == expected.pop_front(), "output out of order or changed");
      end
      check(expected.size() <= 2, "more than two transfers held");
    end
  endtask

  initial begin
    int start;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    stalled = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Random rates, then a stalled consumer, then full streaming
    phase(Cycles, 70, 60);
    phase(200, 100, 0);
    check(expected.size() == 2, "a stalled slice does not hold two transfers");
    phase(Cycles / 4, 100, 30);
    start = given;
    phase(1000, 100, 100);
    $display("tb_reg_slice: %0d transfers in 1000 streaming cycles", given - start);
    check(given - start >= 998, "streaming below one transfer a cycle");
    phase(20, 0, 100);
    check(expected.size() == 0, "transfers left after the drain");
    check(taken == given, "transfers lost or duplicated");

    $display("tb_reg_slice: %0d transfers", given);
    if (errors == 0) $display("tb_reg_slice: PASS");
    else $fatal(1, "tb_reg_slice: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
