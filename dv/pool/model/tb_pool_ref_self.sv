// Pooling reference arithmetic against the NumPy cases

module tb_pool_ref_self;

  import bzt_pkg::*;
  import bzt_pool_ref_pkg::*;

  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_double(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_exact(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_pool_ref_bf16_round_exact(input int unsigned value);
  import "DPI-C" function int bzt_pool_ref_env_check();
  import "DPI-C" function int bzt_pool_ref_cross_check(
    input int unsigned seed,
    input int count
  );

  localparam int CrossChecks = 200000;

  int errors;

  function automatic void mismatch(input string message);
    errors++;
    if (errors <= 20) $error("tb_pool_ref_self: %s", message);
  endfunction

  initial begin
    int handle, count;
    string line;
    bzt_pool_fwd_case bags[$];
    bzt_pool_bwd_case updates[$];

    // Products
    handle = $fopen("dv/tests/cases/pool_mul.txt", "r");
    if (handle == 0) mismatch("dv/tests/cases/pool_mul.txt missing");
    count = 0;
    while (handle != 0) begin
      bit [31:0] left, right, expected, seen;
      line = case_line(handle);
      if (line == "") break;
      if ($sscanf(line, "%h %h %h", left, right, expected) != 3) begin
        mismatch($sformatf("unparsed product line: %s", line));
        break;
      end
      seen = fp32_mul(left, right);
      if (seen !== expected)
        mismatch($sformatf("%h x %h expected %h seen %h", left, right, expected, seen));
      seen = bzt_pool_ref_fp32_mul_double(left, right);
      if (seen !== expected)
        mismatch($sformatf("double path: %h x %h expected %h seen %h", left, right, expected,
                           seen));
      seen = bzt_pool_ref_fp32_mul_exact(left, right);
      if (seen !== expected)
        mismatch($sformatf("integer path: %h x %h expected %h seen %h", left, right, expected,
                           seen));
      count++;
    end
    if (handle != 0) $fclose(handle);
    $display("tb_pool_ref_self: %0d products", count);
    if (count == 0) mismatch("no products");

    // Roundings to BF16
    handle = $fopen("dv/tests/cases/pool_narrow.txt", "r");
    if (handle == 0) mismatch("dv/tests/cases/pool_narrow.txt missing");
    count = 0;
    while (handle != 0) begin
      bit [31:0] value;
      bit [15:0] expected, seen;
      line = case_line(handle);
      if (line == "") break;
      if ($sscanf(line, "%h %h", value, expected) != 2) begin
        mismatch($sformatf("unparsed rounding line: %s", line));
        break;
      end
      seen = bf16_round(value);
      if (seen !== expected)
        mismatch($sformatf("BF16 of %h expected %h seen %h", value, expected, seen));
      seen = 16'(bzt_pool_ref_bf16_round_exact(value));
      if (seen !== expected)
        mismatch($sformatf("neighbour path: BF16 of %h expected %h seen %h", value, expected,
                           seen));
      count++;
    end
    if (handle != 0) $fclose(handle);
    $display("tb_pool_ref_self: %0d roundings", count);
    if (count == 0) mismatch("no roundings");

    // Host arithmetic and the shared routine against the exact paths
    begin
      int code, mismatches;
      code = bzt_pool_ref_env_check();
      if (code != 0) mismatch($sformatf("host arithmetic is not IEEE default (%0d)", code));
      mismatches = bzt_pool_ref_cross_check($urandom(), CrossChecks);
      if (mismatches != 0)
        mismatch($sformatf("%0d of %0d random operands disagree between the paths", mismatches,
                           CrossChecks));
      $display("tb_pool_ref_self: host check and %0d random operands on both paths", CrossChecks);
    end

    // Forward bags
    if (read_fwd_cases("dv/tests/cases/pool_fwd.txt", bags) <= 0)
      mismatch("dv/tests/cases/pool_fwd.txt missing or unparsed");
    foreach (bags[index]) begin
      pool_acc_t acc;
      pool_row_t seen;
      acc = '0;
      foreach (bags[index].weights[entry])
      acc = acc_add(bags[index].format, acc, bags[index].weights[entry], bags[index].rows[entry]);
      seen = acc_result(bags[index].format, acc);
      if (seen !== bags[index].out) begin
        mismatch($sformatf(
                 "forward bag %0d (format %0d, %0d entries): expected %h seen %h",
                 index,
                 bags[index].format,
                 bags[index].weights.size(),
                 bags[index].out,
                 seen
                 ));
      end
    end
    $display("tb_pool_ref_self: %0d forward bags", bags.size());

    // Backward payloads
    if (read_bwd_cases("dv/tests/cases/pool_bwd.txt", updates) <= 0)
      mismatch("dv/tests/cases/pool_bwd.txt missing or unparsed");
    foreach (updates[index]) begin
      pool_row_t seen;
      seen = scale_row(updates[index].format, updates[index].weight, updates[index].grad);
      if (seen !== updates[index].payload) begin
        mismatch($sformatf(
                 "payload %0d (format %0d, weight %h): expected %h seen %h",
                 index,
                 updates[index].format,
                 updates[index].weight,
                 updates[index].payload,
                 seen
                 ));
      end
    end
    $display("tb_pool_ref_self: %0d backward payloads", updates.size());

    if (errors == 0) $display("tb_pool_ref_self: PASS");
    else $error("tb_pool_ref_self: %0d mismatches", errors);
    $finish;
  end

endmodule
