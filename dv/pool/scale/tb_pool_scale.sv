// Backward payload scaling test

module tb_pool_scale;
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned weight,
    input int unsigned element
  );
  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_double(
    input int unsigned weight,
    input int unsigned element
  );
  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_class(
    input int unsigned weight,
    input int unsigned element
  );
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);
  import "DPI-C" function int unsigned bzt_pool_ref_bf16_round_exact(input int unsigned value);
  import "DPI-C" function int unsigned bzt_pool_ref_bf16_tie(input int unsigned value);

  localparam int unsigned RandomBeats = 24000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned MinCornerCount = 50;

  // Classes of the C reference
  localparam int unsigned ClassTie = 1;
  localparam int unsigned ClassSubnormal = 2;
  localparam int unsigned ClassOverflow = 4;
  localparam int unsigned ClassNan = 8;
  localparam int unsigned ClassZero = 32;
  localparam int unsigned ClassUp = 64;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  pool_scale_t scale;
  data_t       grad_data;
  pool_beat_t  beat;

  bzt_pool_scale dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .scale_i    (scale),
      .grad_data_i(grad_data),
      .beat_o     (beat)
  );

  always #5 clk = ~clk;

  typedef struct {
    beat_t   beat;
    format_e format;
    fp32_t   weight;
    data_t   grad;
    data_t   data;
  } expect_t;

  expect_t expected           [longint];
  data_t   next_grad;
  bit      grad_due = 1'b0;
  longint  cycle = 0;
  int      errors = 0;
  int      beats_checked = 0;
  longint  fp32_checks = 0;
  longint  bf16_checks = 0;

  // Corner counters, by format
  int      fp32_ties = 0;
  int      fp32_ties_up = 0;
  int      fp32_subnormal = 0;
  int      fp32_overflow = 0;
  int      fp32_nan = 0;
  int      fp32_neg_zero = 0;
  int      fp32_pos_zero = 0;
  int      fp32_inf_in = 0;
  int      fp32_sub_in = 0;
  int      bf16_ties = 0;
  int      bf16_ties_up = 0;
  int      bf16_subnormal = 0;
  int      bf16_overflow = 0;
  int      bf16_nan = 0;
  int      bf16_neg_zero = 0;
  int      bf16_pos_zero = 0;
  int      bf16_inf_in = 0;
  int      bf16_sub_in = 0;

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_scale: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Operands
  // -------------------------------------------------------------------------

  function automatic fp32_t make_fp32(bit sign, int unsigned exponent, logic [22:0] frac);
    return {sign, 8'(exponent), frac};
  endfunction

  function automatic fp32_t corner_fp32();
    case ($urandom_range(
        13
    ))
      0: return make_fp32(1'($urandom), 0, 0);
      1: return make_fp32(1'($urandom), 0, 23'($urandom));
      2: return make_fp32(1'($urandom), 0, 23'd1);
      3: return make_fp32(1'($urandom), 1, 0);
      4: return make_fp32(1'($urandom), 127, 0);
      5: return make_fp32(1'($urandom), 254, '1);
      6: return make_fp32(1'($urandom), 255, 0);
      7: return make_fp32(1'($urandom), 255, 23'h40_0000);
      8: return make_fp32(1'($urandom), 255, 23'($urandom) | 23'd1);
      9: return make_fp32(1'($urandom), $urandom_range(1, 30), 23'($urandom));
      10: return make_fp32(1'($urandom), $urandom_range(225, 254), 23'($urandom));
      11: return make_fp32(1'($urandom), 0, 23'h7F_FFFF);
      12: return make_fp32(1'($urandom), 126, 23'h40_0000);
      default: return make_fp32(1'($urandom), $urandom_range(254), 23'($urandom));
    endcase
  endfunction

  // Weight, with a chance of a value whose product with a power-of-two or
  // an odd element lands on a tie
  function automatic fp32_t draw_weight(format_e format);
    int unsigned mode;
    mode = $urandom_range(99);
    if (mode < 30) return corner_fp32();
    if (mode < 45) begin
      // Low half 0x8000 gives BF16 ties against power-of-two elements
      return make_fp32(1'($urandom), $urandom_range(100, 150), {7'($urandom), 16'h8000});
    end
    if (mode < 55) return make_fp32(1'($urandom), $urandom_range(120, 134), 23'h40_0000);
    if (mode < 70) return make_fp32(1'($urandom), $urandom_range(1, 254), 23'($urandom));
    return make_fp32(1'($urandom), $urandom_range(100, 150), 23'($urandom));
  endfunction

  // FP32 element, odd fractions against a 1.5 weight give FP32 ties
  function automatic fp32_t draw_fp32_element();
    int unsigned mode;
    mode = $urandom_range(99);
    if (mode < 25) return corner_fp32();
    if (mode < 40) return make_fp32(1'($urandom), $urandom_range(120, 134), 23'($urandom) | 23'd1);
    if (mode < 50) return make_fp32(1'($urandom), $urandom_range(100, 150), 23'd0);
    if (mode < 60) return make_fp32(1'($urandom), $urandom_range(1, 20), 23'($urandom));
    return make_fp32(1'($urandom), $urandom_range(80, 170), 23'($urandom));
  endfunction

  function automatic bf16_t draw_bf16_element();
    fp32_t value;
    int unsigned mode;
    mode = $urandom_range(99);
    if (mode < 25) begin
      value = corner_fp32();
      // Keep NaN a NaN once cut to the upper half
      if (value[30:23] == 8'hFF && value[22:16] == '0 && value[15:0] != '0) value[16] = 1'b1;
      return value[31:16];
    end
    if (mode < 45) return {1'($urandom), 8'($urandom_range(100, 150)), 7'd0};
    if (mode < 55) return {1'($urandom), 8'($urandom_range(0, 12)), 7'($urandom)};
    return {1'($urandom), 8'($urandom_range(60, 190)), 7'($urandom)};
  endfunction

  // -------------------------------------------------------------------------
  // Reference
  // -------------------------------------------------------------------------

  function automatic void count_fp32(fp32_t weight, fp32_t element, fp32_t product);
    int unsigned flags;
    flags = bzt_pool_ref_fp32_mul_class(weight, element);
    if (flags & ClassTie) begin
      fp32_ties++;
      if (flags & ClassUp) fp32_ties_up++;
      if (product[0] !== 1'b0) begin
        report_error($sformatf("reference tie %h x %h is not even", weight, element));
      end
    end
    if (flags & ClassSubnormal) fp32_subnormal++;
    if (flags & ClassOverflow) fp32_overflow++;
    if (flags & ClassNan) fp32_nan++;
    if ((flags & ClassZero) && product[31]) fp32_neg_zero++;
    if ((flags & ClassZero) && !product[31]) fp32_pos_zero++;
    if ((weight[30:0] == 31'h7F80_0000) || (element[30:0] == 31'h7F80_0000)) fp32_inf_in++;
    if ((weight[30:23] == 8'h00 && weight[22:0] != '0) ||
        (element[30:23] == 8'h00 && element[22:0] != '0)) begin
      fp32_sub_in++;
    end
  endfunction

  function automatic expect_t model(beat_t beat_index, format_e format, fp32_t weight, data_t grad);
    expect_t result;
    fp32_t   element;
    fp32_t   product;
    fp32_t   second;
    bf16_t   narrow;
    result.beat   = beat_index;
    result.format = format;
    result.weight = weight;
    result.grad   = grad;
    result.data   = '0;
    if (format == FMT_FP32) begin
      for (int lane = 0; lane < Fp32PerBeat; lane++) begin
        element = grad[lane*32+:32];
        product = bzt_ref_fp32_mul(weight, element);
        second  = bzt_pool_ref_fp32_mul_double(weight, element);
        if (second !== product) begin
          report_error($sformatf("reference paths disagree on %h x %h", weight, element));
        end
        count_fp32(weight, element, product);
        result.data[lane*32+:32] = product;
      end
    end else begin
      for (int lane = 0; lane < Bf16PerBeat; lane++) begin
        element = {grad[lane*16+:16], 16'h0000};
        product = bzt_ref_fp32_mul(weight, element);
        narrow  = bf16_t'(bzt_ref_bf16_round(product));
        if (bf16_t'(bzt_pool_ref_bf16_round_exact(product)) !== narrow) begin
          report_error($sformatf("reference paths disagree on BF16 of %h", product));
        end
        if (bzt_pool_ref_bf16_tie(product) != 0) begin
          bf16_ties++;
          if (product[16]) bf16_ties_up++;
        end
        if (narrow[14:7] == 8'h00 && narrow[6:0] != '0) bf16_subnormal++;
        if (narrow[14:0] == 15'h7F80 && product[30:23] != 8'hFF) bf16_overflow++;
        if (narrow == Bf16QuietNan) bf16_nan++;
        if (narrow == 16'h8000) bf16_neg_zero++;
        if (narrow == 16'h0000) bf16_pos_zero++;
        if (element[30:0] == 31'h7F80_0000 || weight[30:0] == 31'h7F80_0000) bf16_inf_in++;
        if (element[30:23] == 8'h00 && element[22:0] != '0) bf16_sub_in++;
        result.data[lane*16+:16] = narrow;
      end
    end
    return result;
  endfunction

  function automatic void compare(expect_t want);
    if ($isunknown(beat.beat) || $isunknown(beat.data)) begin
      report_error("payload beat has unknown bits");
      return;
    end
    if (beat.beat !== want.beat) begin
      report_error($sformatf("beat index %0d, expected %0d", beat.beat, want.beat));
    end
    if (want.format == FMT_FP32) begin
      for (int lane = 0; lane < Fp32PerBeat; lane++) begin
        if (beat.data[lane*32+:32] !== want.data[lane*32+:32]) begin
          report_error($sformatf(
                       "FP32 lane %0d: %h x %h gave %h, expected %h",
                       lane,
                       want.weight,
                       want.grad[lane*32+:32],
                       beat.data[lane*32+:32],
                       want.data[lane*32+:32]
                       ));
        end
      end
      fp32_checks += longint'(Fp32PerBeat);
    end else begin
      for (int lane = 0; lane < Bf16PerBeat; lane++) begin
        if (beat.data[lane*16+:16] !== want.data[lane*16+:16]) begin
          report_error($sformatf(
                       "BF16 lane %0d: %h x %h gave %h, expected %h",
                       lane,
                       want.weight,
                       want.grad[lane*16+:16],
                       beat.data[lane*16+:16],
                       want.data[lane*16+:16]
                       ));
        end
      end
      bf16_checks += longint'(Bf16PerBeat);
    end
    beats_checked++;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic data_t draw_grad(format_e format);
    data_t value;
    if (format == FMT_FP32) begin
      for (int lane = 0; lane < Fp32PerBeat; lane++) value[lane*32+:32] = draw_fp32_element();
    end else begin
      for (int lane = 0; lane < Bf16PerBeat; lane++) value[lane*16+:16] = draw_bf16_element();
    end
    return value;
  endfunction

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  // Check the output, drive the command and the data due from the last
  // command, then move to the next falling edge
  task automatic step(input bit send, input beat_t beat_index, input format_e format,
                      input fp32_t weight);
    data_t grad;
    if (!rst_n) begin
      if (beat.valid !== 1'b0) report_error("payload beat valid in reset");
    end else if (expected.exists(cycle)) begin
      if (beat.valid !== 1'b1) begin
        report_error("payload beat missing");
      end else begin
        compare(expected[cycle]);
      end
      expected.delete(cycle);
    end else if (beat.valid !== 1'b0) begin
      report_error($sformatf("unexpected payload beat, valid %b", beat.valid));
    end

    grad_data    = grad_due ? next_grad : random_data();
    grad_due     = 1'b0;

    scale        = '0;
    scale.beat   = beat_t'($urandom());
    scale.weight = $urandom();
    scale.format = format_e'($urandom_range(1));
    if (send) begin
      grad         = draw_grad(format);
      scale.valid  = 1'b1;
      scale.beat   = beat_index;
      scale.weight = weight;
      scale.format = format;
      next_grad    = grad;
      grad_due     = 1'b1;
      if (rst_n) expected[cycle+longint'(ScaleLatency)] = model(beat_index, format, weight, grad);
    end

    @(negedge clk);
    cycle++;
  endtask

  // Send updates of four beats with random gaps, as issue does
  task automatic run_updates(int beats_wanted);
    format_e format;
    fp32_t   weight;
    int      sent;
    sent = 0;
    while (sent < beats_wanted) begin
      format = format_e'($urandom_range(1));
      weight = draw_weight(format);
      for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
        step(1'b1, beat_t'(beat_index), format, weight);
        sent++;
      end
      repeat ($urandom_range(3) == 0 ? $urandom_range(1, 6) : 0) step(1'b0, '0, FMT_FP32, '0);
      if (sent % 4000 == 0) begin
        $display("tb_pool_scale: %0d beats sent, %0d checked", sent, beats_checked);
      end
    end
  endtask

  function automatic void require(string name, int count, int minimum);
    if (count < minimum)
      report_error($sformatf("%s seen %0d times, need %0d", name, count, minimum));
  endfunction

  initial begin
    scale     = '0;
    grad_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed ties: 1.5 times an odd fraction, and BF16 halves
    for (int step_index = 0; step_index < 8; step_index++) begin
      step(1'b1, beat_t'(step_index % 4), FMT_FP32, 32'h3FC0_0000);
    end
    for (int step_index = 0; step_index < 8; step_index++) begin
      step(1'b1, beat_t'(step_index % 4), FMT_BF16, {9'h07F, 7'($urandom), 16'h8000});
    end
    repeat (8) step(1'b0, '0, FMT_FP32, '0);

    $display("tb_pool_scale: random updates");
    run_updates(RandomBeats / 2);

    // Reset in mid-stream: nothing sent before it may come out after it
    $display("tb_pool_scale: reset in mid-stream");
    for (int beat_index = 0; beat_index < 3; beat_index++) begin
      step(1'b1, beat_t'(beat_index), FMT_BF16, draw_weight(FMT_BF16));
    end
    expected.delete();
    rst_n = 1'b0;
    #1;
    repeat (2) step(1'b0, '0, FMT_FP32, '0);
    rst_n = 1'b1;
    run_updates(RandomBeats / 2);
    repeat (ScaleLatency + 2) step(1'b0, '0, FMT_FP32, '0);

    if (expected.size() != 0) report_error($sformatf("%0d beats never came", expected.size()));

    // Every corner of the arithmetic must have been reached
    require("FP32 tie", fp32_ties, MinCornerCount);
    require("FP32 tie rounded up", fp32_ties_up, MinCornerCount);
    require("FP32 subnormal product", fp32_subnormal, MinCornerCount);
    require("FP32 overflow", fp32_overflow, MinCornerCount);
    require("FP32 NaN", fp32_nan, MinCornerCount);
    require("FP32 -0.0", fp32_neg_zero, MinCornerCount);
    require("FP32 +0.0", fp32_pos_zero, MinCornerCount);
    require("FP32 infinite operand", fp32_inf_in, MinCornerCount);
    require("FP32 subnormal operand", fp32_sub_in, MinCornerCount);
    require("BF16 tie", bf16_ties, MinCornerCount);
    require("BF16 tie rounded up", bf16_ties_up, MinCornerCount);
    require("BF16 subnormal result", bf16_subnormal, MinCornerCount);
    require("BF16 overflow", bf16_overflow, MinCornerCount);
    require("BF16 NaN", bf16_nan, MinCornerCount);
    require("BF16 -0.0", bf16_neg_zero, MinCornerCount);
    require("BF16 +0.0", bf16_pos_zero, MinCornerCount);
    require("BF16 infinite operand", bf16_inf_in, MinCornerCount);
    require("BF16 subnormal operand", bf16_sub_in, MinCornerCount);

    $display("tb_pool_scale: %0d beats, %0d FP32 and %0d BF16 elements checked", beats_checked,
             fp32_checks, bf16_checks);
    $display("tb_pool_scale: FP32 ties %0d (%0d up), subnormal %0d, overflow %0d, NaN %0d",
             fp32_ties, fp32_ties_up, fp32_subnormal, fp32_overflow, fp32_nan);
    $display("tb_pool_scale: BF16 ties %0d (%0d up), subnormal %0d, overflow %0d, NaN %0d",
             bf16_ties, bf16_ties_up, bf16_subnormal, bf16_overflow, bf16_nan);
    if (errors != 0) begin
      $error("tb_pool_scale: FAIL with %0d errors", errors);
      $finish(1);
    end
    $display("tb_pool_scale: PASS");
    $finish;
  end

endmodule
