// Reference arithmetic self-test

module tb_ref_fp_self;

  import "DPI-C" function int unsigned bzt_ref_word_add(
    input int format,
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned left,
    input int unsigned right
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_scale(
    input int unsigned value,
    input int shift
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_sqrt(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_fp32_div(
    input int unsigned dividend,
    input int unsigned divisor
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_neg(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_ada_rate(
    input int unsigned m,
    input int unsigned lr,
    input int unsigned eps
  );

  localparam int MaxVectors = 4096;

  typedef enum {
    OP_SQRT,
    OP_DIV,
    OP_MUL,
    OP_SCALE,
    OP_NEG,
    OP_BF16,
    OP_RATE
  } op_e;

  typedef struct {
    op_e       op;
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] c;
    bit [31:0] expected;
    string     why;
  } hand_case_t;

  logic [127:0] vectors[0:MaxVectors];
  int errors;
  int count;
  hand_case_t cases[$];

  function automatic void add(input op_e op, input bit [31:0] a, input bit [31:0] b,
                              input bit [31:0] c, input bit [31:0] expected, input string why);
    hand_case_t item;
    item.op = op;
    item.a = a;
    item.b = b;
    item.c = c;
    item.expected = expected;
    item.why = why;
    cases.push_back(item);
  endfunction

  // Cases worked out from the bit patterns, one operation each
  task automatic hand_cases();
    // Square roots: exact squares, subnormal radicands, the largest value, specials
    add(OP_SQRT, 32'h0000_0000, 0, 0, 32'h0000_0000, "sqrt +0");
    add(OP_SQRT, 32'h8000_0000, 0, 0, 32'h8000_0000, "sqrt -0 is -0");
    add(OP_SQRT, 32'h3F80_0000, 0, 0, 32'h3F80_0000, "sqrt 1");
    add(OP_SQRT, 32'h4080_0000, 0, 0, 32'h4000_0000, "sqrt 4");
    add(OP_SQRT, 32'h4110_0000, 0, 0, 32'h4040_0000, "sqrt 9");
    add(OP_SQRT, 32'h3E80_0000, 0, 0, 32'h3F00_0000, "sqrt 0.25");
    add(OP_SQRT, 32'h3F80_2002, 0, 0, 32'h3F80_1000, "sqrt (1 + 2^-11)^2");
    add(OP_SQRT, 32'h4000_0000, 0, 0, 32'h3FB5_04F3, "sqrt 2, rounded down");
    add(OP_SQRT, 32'h0000_0002, 0, 0, 32'h1A80_0000, "sqrt 2^-148");
    add(OP_SQRT, 32'h0000_0001, 0, 0, 32'h1A35_04F3, "sqrt 2^-149");
    add(OP_SQRT, 32'h0020_0000, 0, 0, 32'h1F80_0000, "sqrt 2^-128");
    add(OP_SQRT, 32'h0080_0000, 0, 0, 32'h2000_0000, "sqrt smallest normal");
    add(OP_SQRT, 32'h7F7F_FFFF, 0, 0, 32'h5F7F_FFFF, "sqrt largest finite");
    add(OP_SQRT, 32'h7F80_0000, 0, 0, 32'h7F80_0000, "sqrt +inf");
    add(OP_SQRT, 32'hFF80_0000, 0, 0, 32'h7FC0_0000, "sqrt -inf");
    add(OP_SQRT, 32'hBF80_0000, 0, 0, 32'h7FC0_0000, "sqrt -1");
    add(OP_SQRT, 32'h8000_0001, 0, 0, 32'h7FC0_0000, "sqrt negative subnormal");
    add(OP_SQRT, 32'h7FC0_0000, 0, 0, 32'h7FC0_0000, "sqrt quiet NaN");
    add(OP_SQRT, 32'hFFC0_0000, 0, 0, 32'h7FC0_0000, "sqrt negative quiet NaN");
    add(OP_SQRT, 32'h7F80_0001, 0, 0, 32'h7FC0_0000, "sqrt signalling NaN");
    add(OP_SQRT, 32'hFFA0_0000, 0, 0, 32'h7FC0_0000, "sqrt negative signalling NaN");

    // Quotients: exact, rounded, ties and underflow into subnormals, overflow, specials
    add(OP_DIV, 32'h40C0_0000, 32'h4040_0000, 0, 32'h4000_0000, "6 / 3");
    add(OP_DIV, 32'h3F80_0000, 32'h4080_0000, 0, 32'h3E80_0000, "1 / 4");
    add(OP_DIV, 32'h3F80_0000, 32'h4040_0000, 0, 32'h3EAA_AAAB, "1 / 3, rounded up");
    add(OP_DIV, 32'h4000_0000, 32'h4040_0000, 0, 32'h3F2A_AAAB, "2 / 3, rounded up");
    add(OP_DIV, 32'hBF80_0000, 32'h4040_0000, 0, 32'hBEAA_AAAB, "-1 / 3");
    add(OP_DIV, 32'h3F80_0000, 32'h3F80_0001, 0, 32'h3F7F_FFFE, "1 / (1 + 2^-23), rounded down");
    add(OP_DIV, 32'h0000_0003, 32'h4000_0000, 0, 32'h0000_0002, "3 ulp / 2, tie to even up");
    add(OP_DIV, 32'h0000_0005, 32'h4000_0000, 0, 32'h0000_0002, "5 ulp / 2, tie to even down");
    add(OP_DIV, 32'h0000_0007, 32'h4000_0000, 0, 32'h0000_0004, "7 ulp / 2, tie to even up");
    add(OP_DIV, 32'h0000_0001, 32'h4000_0000, 0, 32'h0000_0000, "1 ulp / 2, tie to zero");
    add(OP_DIV, 32'h8000_0003, 32'h4000_0000, 0, 32'h8000_0002, "-3 ulp / 2");
    add(OP_DIV, 32'h8000_0001, 32'h4000_0000, 0, 32'h8000_0000, "-1 ulp / 2 to -0");
    add(OP_DIV, 32'h0000_0001, 32'h4080_0000, 0, 32'h0000_0000, "1 ulp / 4 to zero");
    add(OP_DIV, 32'h0080_0000, 32'h4000_0000, 0, 32'h0040_0000, "smallest normal / 2");
    add(OP_DIV, 32'h3F80_0000, 32'h7F7F_FFFF, 0, 32'h0020_0000, "1 / largest finite, 2^-128");
    add(OP_DIV, 32'h0080_0000, 32'h0000_0001, 0, 32'h4B00_0000, "smallest normal / 1 ulp");
    add(OP_DIV, 32'h007F_FFFF, 32'h0000_0001, 0, 32'h4AFF_FFFE, "largest subnormal / 1 ulp");
    add(OP_DIV, 32'h7F7F_FFFF, 32'h3F00_0000, 0, 32'h7F80_0000, "largest finite / 0.5");
    add(OP_DIV, 32'h7F7F_FFFF, 32'h3F7F_FFFF, 0, 32'h7F80_0000, "exactly 2^128");
    add(OP_DIV, 32'h3F80_0000, 32'h0000_0001, 0, 32'h7F80_0000, "1 / 1 ulp");
    add(OP_DIV, 32'hBF80_0000, 32'h0000_0001, 0, 32'hFF80_0000, "-1 / 1 ulp");
    add(OP_DIV, 32'h3F80_0000, 32'h0000_0000, 0, 32'h7F80_0000, "1 / +0");
    add(OP_DIV, 32'h3F80_0000, 32'h8000_0000, 0, 32'hFF80_0000, "1 / -0");
    add(OP_DIV, 32'hBF80_0000, 32'h0000_0000, 0, 32'hFF80_0000, "-1 / +0");
    add(OP_DIV, 32'h0000_0000, 32'h0000_0000, 0, 32'h7FC0_0000, "0 / 0");
    add(OP_DIV, 32'h8000_0000, 32'h8000_0000, 0, 32'h7FC0_0000, "-0 / -0");
    add(OP_DIV, 32'h7F80_0000, 32'h7F80_0000, 0, 32'h7FC0_0000, "inf / inf");
    add(OP_DIV, 32'hFF80_0000, 32'h7F80_0000, 0, 32'h7FC0_0000, "-inf / inf");
    add(OP_DIV, 32'h0000_0000, 32'h7F80_0000, 0, 32'h0000_0000, "0 / inf");
    add(OP_DIV, 32'h8000_0000, 32'h7F80_0000, 0, 32'h8000_0000, "-0 / inf");
    add(OP_DIV, 32'h0000_0000, 32'hFF80_0000, 0, 32'h8000_0000, "0 / -inf");
    add(OP_DIV, 32'h3F80_0000, 32'hFF80_0000, 0, 32'h8000_0000, "1 / -inf");
    add(OP_DIV, 32'h7F80_0000, 32'h0000_0000, 0, 32'h7F80_0000, "inf / 0");
    add(OP_DIV, 32'h7F80_0000, 32'h8000_0000, 0, 32'hFF80_0000, "inf / -0");
    add(OP_DIV, 32'h7F80_0000, 32'h3F80_0000, 0, 32'h7F80_0000, "inf / 1");
    add(OP_DIV, 32'h3F80_0000, 32'h7FC0_0000, 0, 32'h7FC0_0000, "1 / NaN");
    add(OP_DIV, 32'h7F80_0001, 32'h3F80_0000, 0, 32'h7FC0_0000, "signalling NaN / 1");
    add(OP_DIV, 32'hFFC0_0000, 32'h0000_0000, 0, 32'h7FC0_0000, "-NaN / 0");

    // Products: ties both ways, overflow, underflow, specials
    add(OP_MUL, 32'h3FC0_0000, 32'h3FC0_0000, 0, 32'h4010_0000, "1.5 x 1.5");
    add(OP_MUL, 32'h3F80_0800, 32'h3F80_0800, 0, 32'h3F80_1000, "(1 + 2^-12)^2, tie down");
    add(OP_MUL, 32'h3FC0_0000, 32'h3F80_0001, 0, 32'h3FC0_0002, "1.5 (1 + 2^-23), tie up");
    add(OP_MUL, 32'h3FC0_0000, 32'h3F80_0003, 0, 32'h3FC0_0004, "1.5 (1 + 3 x 2^-23), tie down");
    add(OP_MUL, 32'h5F80_0000, 32'h5F80_0000, 0, 32'h7F80_0000, "2^64 squared");
    add(OP_MUL, 32'h5F7F_FFFF, 32'h5F7F_FFFF, 0, 32'h7F7F_FFFE, "just below 2^64 squared");
    add(OP_MUL, 32'h1F80_0000, 32'h1F80_0000, 0, 32'h0020_0000, "2^-64 squared");
    add(OP_MUL, 32'h1A00_0000, 32'h1A00_0000, 0, 32'h0000_0000, "2^-75 squared, tie to zero");
    add(OP_MUL, 32'h1A00_0001, 32'h1A00_0001, 0, 32'h0000_0001, "above 2^-75 squared");
    add(OP_MUL, 32'h0000_0000, 32'h7F80_0000, 0, 32'h7FC0_0000, "0 x inf");
    add(OP_MUL, 32'h8000_0000, 32'h3F80_0000, 0, 32'h8000_0000, "-0 x 1");
    add(OP_MUL, 32'hBF80_0000, 32'hBF80_0000, 0, 32'h3F80_0000, "-1 x -1");
    add(OP_MUL, 32'h7F80_0001, 32'h3F80_0000, 0, 32'h7FC0_0000, "signalling NaN x 1");

    // Scaling by 2^-6 and 2^-7
    add(OP_SCALE, 32'h4280_0000, 6, 0, 32'h3F80_0000, "64 x 2^-6");
    add(OP_SCALE, 32'h4300_0000, 7, 0, 32'h3F80_0000, "128 x 2^-7");
    add(OP_SCALE, 32'h0000_0060, 6, 0, 32'h0000_0002, "96 ulp x 2^-6, tie up");
    add(OP_SCALE, 32'h0000_00A0, 6, 0, 32'h0000_0002, "160 ulp x 2^-6, tie down");
    add(OP_SCALE, 32'h0000_00E0, 6, 0, 32'h0000_0004, "224 ulp x 2^-6, tie up");
    add(OP_SCALE, 32'h0000_0020, 6, 0, 32'h0000_0000, "32 ulp x 2^-6 to zero");
    add(OP_SCALE, 32'h0000_0040, 7, 0, 32'h0000_0000, "64 ulp x 2^-7 to zero");
    add(OP_SCALE, 32'h0000_00C0, 7, 0, 32'h0000_0002, "192 ulp x 2^-7, tie up");
    add(OP_SCALE, 32'h0080_0000, 6, 0, 32'h0002_0000, "smallest normal x 2^-6");
    add(OP_SCALE, 32'h7F7F_FFFF, 6, 0, 32'h7C7F_FFFF, "largest finite x 2^-6");
    add(OP_SCALE, 32'h7F80_0000, 7, 0, 32'h7F80_0000, "inf x 2^-7");
    add(OP_SCALE, 32'h8000_0000, 6, 0, 32'h8000_0000, "-0 x 2^-6");
    add(OP_SCALE, 32'hFFC0_0000, 6, 0, 32'h7FC0_0000, "-NaN x 2^-6");

    // Negation
    add(OP_NEG, 32'h3F80_0000, 0, 0, 32'hBF80_0000, "-(1)");
    add(OP_NEG, 32'h0000_0000, 0, 0, 32'h8000_0000, "-(+0)");
    add(OP_NEG, 32'h8000_0000, 0, 0, 32'h0000_0000, "-(-0)");
    add(OP_NEG, 32'h7F80_0000, 0, 0, 32'hFF80_0000, "-(inf)");
    add(OP_NEG, 32'h8000_0001, 0, 0, 32'h0000_0001, "-(-1 ulp)");
    add(OP_NEG, 32'h7FC0_0000, 0, 0, 32'h7FC0_0000, "-(NaN)");
    add(OP_NEG, 32'hFFC0_0000, 0, 0, 32'h7FC0_0000, "-(-NaN)");
    add(OP_NEG, 32'h7F80_0001, 0, 0, 32'h7FC0_0000, "-(signalling NaN)");

    // Rounding to BF16
    add(OP_BF16, 32'h3F80_8000, 0, 0, 32'h0000_3F80, "tie to even down");
    add(OP_BF16, 32'h3F81_8000, 0, 0, 32'h0000_3F82, "tie to even up");
    add(OP_BF16, 32'h3F80_8001, 0, 0, 32'h0000_3F81, "above the tie");
    add(OP_BF16, 32'hBF80_8001, 0, 0, 32'h0000_BF81, "negative, above the tie");
    add(OP_BF16, 32'h7F7F_8000, 0, 0, 32'h0000_7F80, "tie to infinity");
    add(OP_BF16, 32'h7F7F_FFFF, 0, 0, 32'h0000_7F80, "largest finite to infinity");
    add(OP_BF16, 32'h0000_8000, 0, 0, 32'h0000_0000, "subnormal tie to zero");
    add(OP_BF16, 32'h0001_8000, 0, 0, 32'h0000_0002, "subnormal tie up");
    add(OP_BF16, 32'h8000_0000, 0, 0, 32'h0000_8000, "-0");
    add(OP_BF16, 32'h7F80_0001, 0, 0, 32'h0000_7FC0, "signalling NaN");
    add(OP_BF16, 32'hFFC0_0000, 0, 0, 32'h0000_7FC0, "negative NaN");

    // Adagrad factor lr / (sqrt(m) + eps): m, lr, eps
    add(OP_RATE, 32'h4080_0000, 32'h3F80_0000, 32'h0000_0000, 32'h3F00_0000, "1 / (sqrt 4 + 0)");
    add(OP_RATE, 32'h4110_0000, 32'h3F80_0000, 32'h3F80_0000, 32'h3E80_0000, "1 / (sqrt 9 + 1)");
    add(OP_RATE, 32'h4080_0000, 32'h3C23_D70A, 32'h0000_0000, 32'h3BA3_D70A, "0.01 / 2");
    add(OP_RATE, 32'h7F80_0000, 32'h3F80_0000, 32'h0000_0000, 32'h0000_0000, "m infinite");
    add(OP_RATE, 32'h0000_0000, 32'h3F80_0000, 32'h0000_0000, 32'h7F80_0000, "m and eps zero");
    add(OP_RATE, 32'h8000_0000, 32'h3F80_0000, 32'h0000_0000, 32'h7F80_0000, "-0 + +0 is +0");
    add(OP_RATE, 32'h8000_0000, 32'h3F80_0000, 32'h8000_0000, 32'hFF80_0000, "-0 + -0 is -0");
    add(OP_RATE, 32'h3F80_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h7F80_0000, "1 + -1 is +0");
    add(OP_RATE, 32'hBF80_0000, 32'h3F80_0000, 32'h0000_0000, 32'h7FC0_0000, "m negative");
    add(OP_RATE, 32'h7FC0_0000, 32'h3F80_0000, 32'h0000_0000, 32'h7FC0_0000, "m NaN");
    add(OP_RATE, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h7FC0_0000, "0 / 0");
    add(OP_RATE, 32'h7F80_0000, 32'h7F80_0000, 32'h0000_0000, 32'h7FC0_0000, "inf / inf");
  endtask

  function automatic bit [31:0] evaluate(input hand_case_t item);
    case (item.op)
      OP_SQRT:  return bzt_ref_fp32_sqrt(item.a);
      OP_DIV:   return bzt_ref_fp32_div(item.a, item.b);
      OP_MUL:   return bzt_ref_fp32_mul(item.a, item.b);
      OP_SCALE: return bzt_ref_fp32_scale(item.a, int'(item.b));
      OP_NEG:   return bzt_ref_fp32_neg(item.a);
      OP_BF16:  return bzt_ref_bf16_round(item.a);
      default:  return bzt_ref_ada_rate(item.a, item.b, item.c);
    endcase
  endfunction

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
          $error(
              "tb_ref_fp_self: format %0d %h + %h expected %h seen %h",
              format,
              row,
              grad,
              expected,
              seen
          );
      end
    end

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

    // Check the hand-worked cases
    hand_cases();
    $display("tb_ref_fp_self: checking %0d hand-worked cases", cases.size());
    foreach (cases[index]) begin
      bit [31:0] seen;
      seen = evaluate(cases[index]);
      if (seen !== cases[index].expected) begin
        errors++;
        $error("tb_ref_fp_self: %s (%s %h %h %h) expected %h seen %h", cases[index].why,
               cases[index].op.name(), cases[index].a, cases[index].b, cases[index].c,
               cases[index].expected, seen);
      end
    end

    if (errors == 0) $display("tb_ref_fp_self: PASS");
    else $error("tb_ref_fp_self: %0d mismatches", errors);
    $finish;
  end

endmodule
