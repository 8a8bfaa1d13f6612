// Reference rounding self-test

module tb_ref_fp_self;

  import "DPI-C" function int unsigned bzt_ref_word_add(input int format, input int unsigned row,
                                                          input int unsigned grad);

  localparam int MaxVectors = 4096;

  logic [127:0] vectors [0:MaxVectors];
  int errors;
  int count;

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

    if (errors == 0) $display("tb_ref_fp_self: PASS");
    else $error("tb_ref_fp_self: %0d of %0d vectors wrong", errors, count);
    $finish;
  end

endmodule
