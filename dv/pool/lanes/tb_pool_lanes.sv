// Pooling lane test

module tb_pool_lanes;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_double(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bzt_pool_ref_bf16_round_exact(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);
  import "DPI-C" function int bzt_pool_ref_fp32_mul_tie(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int bzt_pool_ref_env_check();

  localparam int unsigned RandomProducts = 300000;
  localparam int unsigned RandomNarrows = 400000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam longint WatchdogCycles = 2000000;
  localparam string MulCaseFile = "dv/tests/cases/pool_mul.txt";
  localparam string NarrowCaseFile = "dv/tests/cases/pool_narrow.txt";

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] result;
  } mul_case_t;

  typedef struct {
    logic [31:0] value;
    logic [15:0] rounded;
  } narrow_case_t;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] result;
  } expect_t;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  logic  mul_valid;
  fp32_t mul_a;
  fp32_t mul_b;
  logic  product_valid;
  fp32_t product;
  fp32_t narrow_in;
  bf16_t narrow_out;

  bzt_fp_mul u_mul (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (mul_valid),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .valid_o  (product_valid),
      .product_o(product)
  );

  bzt_fp_narrow u_narrow (
      .value_i(narrow_in),
      .value_o(narrow_out)
  );

  always #5 clk = ~clk;

  // Products worked by hand
  mul_case_t mul_cases[] = '{
      '{32'h3F800000, 32'h3F800000, 32'h3F800000},  // plain values
      '{32'h40000000, 32'h40400000, 32'h40C00000},
      '{32'hC0400000, 32'h40000000, 32'hC0C00000},
      '{32'h80000000, 32'h3F800000, 32'h80000000},  // zeros of both signs
      '{32'h00000000, 32'hBF800000, 32'h80000000},
      '{32'h80000000, 32'h80000000, 32'h00000000},
      '{32'h00000000, 32'h00000001, 32'h00000000},
      '{32'h80000000, 32'h7F7FFFFF, 32'h80000000},
      '{32'h7F800000, 32'h3F800000, 32'h7F800000},  // infinities
      '{32'h7F800000, 32'hBF800000, 32'hFF800000},
      '{32'hFF800000, 32'hFF800000, 32'h7F800000},
      '{32'h7F800000, 32'h00000001, 32'h7F800000},
      '{32'h7F800000, 32'h00000000, 32'h7FC00000},  // infinity and zero
      '{32'h80000000, 32'hFF800000, 32'h7FC00000},
      '{32'h7FC00000, 32'h3F800000, 32'h7FC00000},  // NaN in
      '{32'hFFFFFFFF, 32'h00000000, 32'h7FC00000},
      '{32'h7F800001, 32'h7F800000, 32'h7FC00000},
      '{32'h3F800000, 32'h7FA00000, 32'h7FC00000},
      '{32'hFFC00001, 32'hFF800000, 32'h7FC00000},
      '{32'h00000001, 32'h3F800000, 32'h00000001},  // subnormals kept
      '{32'h00000001, 32'h40000000, 32'h00000002},
      '{32'h00000001, 32'h4B000000, 32'h00800000},
      '{32'h00400000, 32'h40000000, 32'h00800000},
      '{32'h00800000, 32'h3F000000, 32'h00400000},
      '{32'h7F000000, 32'h00000001, 32'h34800000},
      '{32'h1F800000, 32'h1F800000, 32'h00200000},
      '{32'h00000001, 32'h3F000000, 32'h00000000},  // subnormal ties
      '{32'h00000001, 32'h3FC00000, 32'h00000002},
      '{32'h00000003, 32'h3F000000, 32'h00000002},
      '{32'h80000001, 32'h3F000000, 32'h80000000},
      '{32'h80000003, 32'h3F000000, 32'h80000002},
      '{32'h00000002, 32'h3E800000, 32'h00000000},
      '{32'h00000002, 32'h3EC00000, 32'h00000001},
      '{32'h00000001, 32'h3F400000, 32'h00000001},
      '{32'h00FFFFFF, 32'h3F000000, 32'h00800000},  // rounding into the normal range
      '{32'h00800001, 32'h3F000000, 32'h00400000},
      '{32'h3F7FFFFF, 32'h00800000, 32'h00800000},
      '{32'h00000001, 32'h00000001, 32'h00000000},  // underflow to zero
      '{32'h80000001, 32'h00000001, 32'h80000000},
      '{32'h3F800001, 32'h3FC00000, 32'h3FC00002},  // normal ties
      '{32'h3F800003, 32'h3FC00000, 32'h3FC00004},
      '{32'h3F800001, 32'h3F800001, 32'h3F800002},
      '{32'h3FFFFFFF, 32'h3FFFFFFF, 32'h407FFFFE},
      '{32'h7F7FFFFF, 32'h40000000, 32'h7F800000},  // overflow
      '{32'h7F7FFFFF, 32'h3F800001, 32'h7F800000},
      '{32'hFF7FFFFF, 32'h40000000, 32'hFF800000},
      '{32'h5F800000, 32'h5F800000, 32'h7F800000},
      '{32'h7F7FFFFF, 32'h3F800000, 32'h7F7FFFFF},  // largest finite
      '{32'h5F800000, 32'h5F7FFFFF, 32'h7F7FFFFF}
  };

  // Roundings worked by hand
  narrow_case_t narrow_cases[] = '{
      '{32'h3F800000, 16'h3F80},
      '{32'h3F808000, 16'h3F80},  // ties
      '{32'h3F818000, 16'h3F82},
      '{32'hBF818000, 16'hBF82},
      '{32'h3F808001, 16'h3F81},
      '{32'h3F807FFF, 16'h3F80},
      '{32'h7F7FFFFF, 16'h7F80},  // overflow
      '{32'h7F7F8000, 16'h7F80},
      '{32'hFF7F8000, 16'hFF80},
      '{32'h7F7F7FFF, 16'h7F7F},
      '{32'h7F800000, 16'h7F80},  // infinities
      '{32'hFF800000, 16'hFF80},
      '{32'h7FC00000, 16'h7FC0},  // NaN
      '{32'h7F800001, 16'h7FC0},
      '{32'hFFFFFFFF, 16'h7FC0},
      '{32'h7FFF0000, 16'h7FC0},
      '{32'h00000000, 16'h0000},  // zeros
      '{32'h80000000, 16'h8000},
      '{32'h00008000, 16'h0000},  // subnormals
      '{32'h00018000, 16'h0002},
      '{32'h00008001, 16'h0001},
      '{32'h80008000, 16'h8000},
      '{32'h0000FFFF, 16'h0001},
      '{32'h007FFFFF, 16'h0080},
      '{32'h00800000, 16'h0080}
  };

  expect_t expected[longint];
  longint cycle = 0;
  int errors = 0;
  int mul_checks = 0;
  int narrow_checks = 0;
  int tie_products = 0;
  int subnormal_products = 0;
  int special_products = 0;
  int resets = 0;
  int file_products = 0;
  int file_roundings = 0;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_lanes: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Operands
  // -------------------------------------------------------------------------

  function automatic logic [31:0] make_fp32(bit sign, int unsigned exponent, logic [22:0] fraction);
    return {sign, 8'(exponent), fraction};
  endfunction

  function automatic logic [31:0] special_value();
    case ($urandom_range(
        9
    ))
      0: return make_fp32(1'($urandom), 0, 0);
      1: return make_fp32(1'($urandom), 255, 0);
      2: return make_fp32(1'($urandom), 255, 23'($urandom()) | 23'd1);
      3: return make_fp32(1'($urandom), 0, 1);
      4: return make_fp32(1'($urandom), 0, 23'h7FFFFF);
      5: return make_fp32(1'($urandom), 1, 0);
      6: return make_fp32(1'($urandom), 254, 23'h7FFFFF);
      7: return make_fp32(1'($urandom), 127, 0);
      8: return make_fp32(1'($urandom), 0, 23'($urandom()));
      default: return make_fp32(1'($urandom), 255, 23'h400000);
    endcase
  endfunction

  // Draw one operand pair, weighted towards ties and the range ends
  function automatic void draw_pair(output logic [31:0] a, output logic [31:0] b);
    int unsigned mode;
    int          exponent;
    mode = $urandom_range(99);
    a = make_fp32(1'($urandom), $urandom_range(1, 254), 23'($urandom()));
    b = make_fp32(1'($urandom), $urandom_range(1, 254), 23'($urandom()));
    if (mode < 15) begin
      a = $urandom();
      b = $urandom();
    end else if (mode < 35) begin
      // Short fractions, so that many products end exactly on a tie
      a = make_fp32(1'($urandom), $urandom_range(100, 154), 23'($urandom()) & 23'h00000F);
      b = make_fp32(1'($urandom), $urandom_range(100, 154), 23'($urandom()) << 19);
      if ($urandom_range(1) == 1) a[22:0] = 23'($urandom());
    end else if (mode < 55) begin
      // Exponent sums near the bottom of the normal range
      exponent = $urandom_range(1, 140);
      a[30:23] = 8'(exponent);
      b[30:23] = 8'(128 - exponent + $urandom_range(30) - 24);
      if ($urandom_range(3) == 0) b[22:0] = 23'($urandom()) & 23'h700000;
    end else if (mode < 65) begin
      // A subnormal operand
      a = make_fp32(1'($urandom), 0, 23'($urandom()) >> $urandom_range(22));
      b[30:23] = 8'($urandom_range(100, 254));
    end else if (mode < 75) begin
      // Exponent sums near overflow
      exponent = $urandom_range(127, 254);
      a[30:23] = 8'(exponent);
      b[30:23] = 8'(254 - exponent + 127 + $urandom_range(2) - 1);
      if ($urandom_range(1) == 1) begin
        a[22:0] = 23'h7FFFFF - 23'($urandom_range(3));
        b[22:0] = 23'($urandom_range(3));
      end
    end else if (mode < 90) begin
      a = special_value();
      if ($urandom_range(1) == 1) b = special_value();
    end
    if ($urandom_range(1) == 1) begin
      logic [31:0] swap;
      swap = a;
      a = b;
      b = swap;
    end
  endfunction

  function automatic bit is_nan(logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != '0);
  endfunction

  function automatic bit is_special(logic [31:0] value);
    return (value[30:23] == 8'hFF) || (value[30:0] == '0);
  endfunction

  // Expected product, with both reference paths compared
  function automatic logic [31:0] model_product(logic [31:0] a, logic [31:0] b);
    logic [31:0] result;
    logic [31:0] check;
    result = bzt_pool_ref_fp32_mul_double(a, b);
    check  = bzt_ref_fp32_mul(a, b);
    if (result != check) begin
      report_error($sformatf("reference paths disagree on %h x %h: %h and %h", a, b, result, check
                   ));
    end
    return result;
  endfunction

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  // Run one cycle from its falling edge: check the lane, drive new operands
  task automatic step(input bit offer, input logic [31:0] a, input logic [31:0] b);
    expect_t want;
    if (expected.exists(cycle)) begin
      want = expected[cycle];
      if (product_valid !== 1'b1) begin
        report_error($sformatf("product of %h x %h missing", want.a, want.b));
      end else if (product !== want.result) begin
        report_error($sformatf("%h x %h gave %h, expected %h", want.a, want.b, product, want.result
                     ));
      end
      mul_checks++;
      expected.delete(cycle);
    end else if (product_valid !== 1'b0) begin
      report_error($sformatf("unexpected product valid %b", product_valid));
    end else if (product !== Fp32NegZero) begin
      report_error($sformatf("product %h between products, expected -0.0", product));
    end

    mul_valid = offer;
    mul_a = offer ? a : $urandom();
    mul_b = offer ? b : $urandom();
    if (offer) begin
      want.a = a;
      want.b = b;
      want.result = model_product(a, b);
      expected[cycle+longint'(MulLatency)] = want;
      if (is_special(a) || is_special(b)) special_products++;
      else if (want.result[30:23] == 8'h00) subnormal_products++;
      if (bzt_pool_ref_fp32_mul_tie(a, b) != 0) tie_products++;
    end
    @(negedge clk);
    cycle++;
  endtask

  task automatic drain_lane();
    repeat (MulLatency + 1) step(1'b0, '0, '0);
    if (expected.size() != 0) report_error("products left over");
  endtask

  // Assert reset in the middle of a cycle with products in flight
  task automatic reset_mid_traffic(int cycles);
    #2;
    rst_n = 1'b0;
    #1;
    if (product_valid !== 1'b0) report_error("product valid in reset");
    expected.delete();
    mul_valid = 1'b0;
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      cycle++;
      if (product_valid !== 1'b0) report_error("product valid in reset");
    end
    rst_n = 1'b1;
    resets++;
  endtask

  // Run the products of the NumPy case file through the lane
  task automatic run_mul_file();
    int    handle;
    string line;
    logic [31:0] a, b, want;
    handle = $fopen(MulCaseFile, "r");
    if (handle == 0) begin
      report_error($sformatf("case file %s missing", MulCaseFile));
      return;
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h %h %h", a, b, want) != 3) begin
        report_error($sformatf("unparsed line in %s: %s", MulCaseFile, line));
        continue;
      end
      if (bzt_pool_ref_fp32_mul_double(a, b) != want) begin
        report_error($sformatf("reference disagrees with %s on %h x %h", MulCaseFile, a, b));
      end
      step(1'b1, a, b);
      file_products++;
    end
    $fclose(handle);
    drain_lane();
  endtask

  // Run the roundings of the ml-dtypes case file through the lane
  task automatic run_narrow_file();
    int           handle;
    string        line;
    logic  [31:0] value;
    logic  [15:0] want;
    handle = $fopen(NarrowCaseFile, "r");
    if (handle == 0) begin
      report_error($sformatf("case file %s missing", NarrowCaseFile));
      return;
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h %h", value, want) != 2) begin
        report_error($sformatf("unparsed line in %s: %s", NarrowCaseFile, line));
        continue;
      end
      narrow_in = value;
      #1;
      if (narrow_out !== want) begin
        report_error($sformatf(
                     "rounding %h gave %h, %s has %h", value, narrow_out, NarrowCaseFile, want));
      end
      file_roundings++;
    end
    $fclose(handle);
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    logic [31:0] a, b;
    logic [31:0] value;
    logic [15:0] seen;
    logic [15:0] want;
    int          env;

    mul_valid = 1'b0;
    mul_a = '0;
    mul_b = '0;
    narrow_in = '0;

    // Check the reference itself first
    env = bzt_pool_ref_env_check();
    if (env != 0) $fatal(1, "tb_pool_lanes: host arithmetic is not IEEE default (%0d)", env);
    foreach (mul_cases[index]) begin
      if (bzt_pool_ref_fp32_mul_double(
              mul_cases[index].a, mul_cases[index].b
          ) != mul_cases[index].result || bzt_ref_fp32_mul(
              mul_cases[index].a, mul_cases[index].b
          ) != mul_cases[index].result) begin
        report_error($sformatf("reference product %0d disagrees with its table", index));
      end
    end
    foreach (narrow_cases[index]) begin
      if (bzt_pool_ref_bf16_round_exact(
              narrow_cases[index].value
          ) != 32'(narrow_cases[index].rounded) || bzt_ref_bf16_round(
              narrow_cases[index].value
          ) != 32'(narrow_cases[index].rounded)) begin
        report_error($sformatf("reference rounding %0d disagrees with its table", index));
      end
    end

    // Leave reset with operands in the first cycle
    repeat (3) @(negedge clk);
    cycle = 3;
    rst_n = 1'b1;
    $display("tb_pool_lanes: %0d directed products, operands both ways", mul_cases.size());
    foreach (mul_cases[index]) begin
      step(1'b1, mul_cases[index].a, mul_cases[index].b);
      if (mul_cases[index].result !=
          bzt_pool_ref_fp32_mul_double(mul_cases[index].a, mul_cases[index].b)) begin
        report_error("directed product table entry broken");
      end
    end
    foreach (mul_cases[index]) begin
      step(1'b1, mul_cases[index].b, mul_cases[index].a);
      if ($urandom_range(3) == 0) step(1'b0, '0, '0);
    end
    drain_lane();

    // Products and roundings of the NumPy and ml-dtypes case files
    run_mul_file();
    run_narrow_file();
    $display("tb_pool_lanes: %0d products and %0d roundings from the case files", file_products,
             file_roundings);

    // Random operands with gaps and two resets in the middle
    $display("tb_pool_lanes: %0d random products", RandomProducts);
    for (int count = 0; count < RandomProducts; count++) begin
      draw_pair(a, b);
      step(1'b1, a, b);
      if ($urandom_range(7) == 0) step(1'b0, '0, '0);
      if (count == RandomProducts / 3 || count == 2 * RandomProducts / 3) begin
        reset_mid_traffic($urandom_range(1, 3));
        step(1'b1, mul_cases[0].a, mul_cases[1].b);
      end
      if (count % 50000 == 49999) begin
        $display("tb_pool_lanes: %0d products checked, %0d ties, %0d subnormal, %0d special",
                 mul_checks, tie_products, subnormal_products, special_products);
      end
    end
    drain_lane();

    // Rounding lane: table, then random values and every low pattern near
    // the ends of the range
    $display("tb_pool_lanes: %0d directed and %0d random roundings", narrow_cases.size(),
             RandomNarrows);
    foreach (narrow_cases[index]) begin
      narrow_in = narrow_cases[index].value;
      #1;
      if (narrow_out !== narrow_cases[index].rounded) begin
        report_error($sformatf(
                     "rounding %h gave %h, expected %h",
                     narrow_cases[index].value,
                     narrow_out,
                     narrow_cases[index].rounded
                     ));
      end
      narrow_checks++;
    end
    for (int count = 0; count < RandomNarrows; count++) begin
      case (count % 4)
        0: value = $urandom();
        1: value = {$urandom_range(1) ? 16'h7F7F : 16'h0000, 16'($urandom())};
        2: value = {1'($urandom), $urandom_range(1) ? 8'hFF : 8'h00, 23'($urandom())};
        default: value = {16'($urandom()), 1'($urandom), 15'($urandom_range(1) ? 0 : $urandom())};
      endcase
      narrow_in = value;
      #1;
      want = 16'(bzt_pool_ref_bf16_round_exact(value));
      if (bzt_ref_bf16_round(value) != 32'(want)) begin
        report_error($sformatf("reference roundings disagree on %h", value));
      end
      seen = narrow_out;
      if (seen !== want) begin
        report_error($sformatf("rounding %h gave %h, expected %h", value, seen, want));
      end
      narrow_checks++;
    end

    $display("tb_pool_lanes: %0d products (%0d ties, %0d subnormal, %0d special), %0d roundings",
             mul_checks, tie_products, subnormal_products, special_products, narrow_checks);
    $display("tb_pool_lanes: %0d resets in mid-traffic", resets);
    if (mul_checks < RandomProducts || narrow_checks < RandomNarrows || resets < 2 ||
        subnormal_products < 1000 || special_products < 1000 || tie_products < 1000 ||
        file_products < 1000 || file_roundings < 200) begin
      report_error("too few checks of some kind");
    end
    if (errors == 0) $display("tb_pool_lanes: PASS");
    else $fatal(1, "tb_pool_lanes: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
