// Reference rounding self-test

module tb_ref_fp_self;

  import "DPI-C" function int unsigned bzt_ref_word_add(input int format, input int unsigned row,
                                                          input int unsigned grad);
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(input int unsigned left,
                                                          input int unsigned right);
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);

  localparam int MaxVectors = 4096;

  logic [127:0] vectors [0:MaxVectors];
  int errors;
  int count;

  // Next line of a case file that is not a comment, or "" at its end
  function automatic string case_line(input int handle);
    string line;
    while (!$feof(handle)) begin
      line = "";
      if ($fgets(line, handle) == 0) return "";
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if (line.len() > 1) return line;
    end
    return "";
  endfunction

  function automatic void mismatch(input string message);
    errors++;
    if (errors < 20) $error("tb_ref_fp_self: %s", message);
  endfunction

  initial begin
    vectors[0] = '0;
    $readmemh("dv/tests/cases/fp_vectors.hex", vectors);
    count = int'(vectors[0]);
    if (count == 0 || count > MaxVectors) begin
      $error("tb_ref_fp_self: vector file missing or empty");
      $finish;
    end
    $display("tb_ref_fp_self: checking %0d vectors", count);

    // Compare every vector with the C routine
    for (int index = 1; index <= count; index++) begin
      logic [31:0] format, row, grad, expected, seen;
      {format, row, grad, expected} = vectors[index];
      seen = bzt_ref_word_add(int'(format), row, grad);
      if (seen !== expected) begin
        errors++;
        if (errors < 20)
          $error("tb_ref_fp_self: format %0d %h + %h expected %h seen %h", format, row, grad,
                 expected, seen);
      end
    end

    $display("tb_ref_fp_self: %0d vectors checked, %0d wrong", count, errors);

    // Compare the products of the NumPy case file
    begin
      int handle, products;
      string line;
      handle = $fopen("dv/tests/cases/pool_mul.txt", "r");
      if (handle == 0) mismatch("dv/tests/cases/pool_mul.txt missing");
      products = 0;
      while (handle != 0) begin
        bit [31:0] left, right, expected, seen;
        line = case_line(handle);
        if (line == "") break;
        if ($sscanf(line, "%h %h %h", left, right, expected) != 3) begin
          mismatch($sformatf("unparsed product line: %s", line));
          break;
        end
        seen = bzt_ref_fp32_mul(left, right);
        if (seen !== expected)
          mismatch($sformatf("%h x %h expected %h seen %h", left, right, expected, seen));
        products++;
      end
      if (handle != 0) $fclose(handle);
      $display("tb_ref_fp_self: %0d products checked", products);
      if (products == 0) mismatch("no products");
    end

    // Compare the BF16 roundings of the ml-dtypes case file
    begin
      int handle, roundings;
      string line;
      handle = $fopen("dv/tests/cases/pool_narrow.txt", "r");
      if (handle == 0) mismatch("dv/tests/cases/pool_narrow.txt missing");
      roundings = 0;
      while (handle != 0) begin
        bit [31:0] value;
        bit [15:0] expected, seen;
        line = case_line(handle);
        if (line == "") break;
        if ($sscanf(line, "%h %h", value, expected) != 2) begin
          mismatch($sformatf("unparsed rounding line: %s", line));
          break;
        end
        seen = 16'(bzt_ref_bf16_round(value));
        if (seen !== expected)
          mismatch($sformatf("BF16 of %h expected %h seen %h", value, expected, seen));
        roundings++;
      end
      if (handle != 0) $fclose(handle);
      $display("tb_ref_fp_self: %0d roundings checked", roundings);
      if (roundings == 0) mismatch("no roundings");
    end

    if (errors == 0) $display("tb_ref_fp_self: PASS");
    else $error("tb_ref_fp_self: %0d mismatches", errors);
    $finish;
  end

endmodule
