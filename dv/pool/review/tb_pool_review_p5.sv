// Canonical NaN and special operands in the lanes, scale and mac

module tb_pool_review_p5;
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bzt_pool_ref_fp32_mul_exact(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bzt_ref_bf16_round(input int unsigned value);
  import "DPI-C" function int unsigned bzt_pool_ref_bf16_round_exact(input int unsigned value);
  import "DPI-C" function int bzt_pool_ref_env_check();

  localparam int unsigned RandomPairs = 20000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam longint WatchdogCycles = 200000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  // Multiply lane
  logic         mul_valid_in;
  fp32_t        mul_a;
  fp32_t        mul_b;
  logic         mul_valid_out;
  fp32_t        mul_product;

  // Rounding lane
  fp32_t        narrow_in;
  bf16_t        narrow_out;

  // Scale
  pool_scale_t  scale_cmd;
  data_t        scale_grad;
  pool_beat_t   scale_beat;

  // Mac
  pool_drain_t  drain;
  pool_result_t result;

  bzt_fp_mul mul (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (mul_valid_in),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .valid_o  (mul_valid_out),
      .product_o(mul_product)
  );

  bzt_fp_narrow narrow (
      .value_i(narrow_in),
      .value_o(narrow_out)
  );

  bzt_pool_scale scale (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .scale_i    (scale_cmd),
      .grad_data_i(scale_grad),
      .beat_o     (scale_beat)
  );

  bzt_pool_mac mac (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .drain_i (drain),
      .result_o(result)
  );

  always #5 clk = ~clk;

  // Expectations by cycle
  fp32_t        mul_expect        [longint];
  pool_beat_t   scale_expect      [longint];
  pool_result_t mac_expect        [longint];
  data_t        grad_next         [longint];
  longint       cycle = 0;

  int           errors = 0;
  int           mul_checks = 0;
  int           narrow_checks = 0;
  int           scale_checks = 0;
  int           mac_checks = 0;
  int           nan_outputs = 0;
  bag_id_t      bag_id = '0;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_review_p5: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // Special operands: signed zeros, subnormals, ones, largest finite,
  // infinities, quiet and signalling NaN of both signs, and BF16 values
  // widened to FP32
  fp32_t specials[] = '{
      32'h00000000,
      32'h80000000,
      32'h00000001,
      32'h807FFFFF,
      32'h00800000,
      32'h3F800000,
      32'hBF800000,
      32'h7F7FFFFF,
      32'hFF7FFFFF,
      32'h7F800000,
      32'hFF800000,
      32'h7FC00000,
      32'hFFC00000,
      32'h7F800001,
      32'hFFBFFFFF,
      32'h7FFFFFFF,
      32'h40490FDB,
      32'h00010000,
      32'h7F810000,
      32'hFFC10000,
      32'h7F7F0000,
      32'h5F800000
  };

  function automatic fp32_t pick_special();
    return specials[$urandom_range(specials.size()-1)];
  endfunction

  // Canonical NaN or the value itself, as the reference gives it
  function automatic fp32_t model_mul(fp32_t a, fp32_t b);
    fp32_t product;
    product = bzt_ref_fp32_mul(a, b);
    if (bzt_pool_ref_fp32_mul_exact(a, b) !== product) begin
      report_error($sformatf("reference multiply paths disagree on %h x %h", a, b));
    end
    return product;
  endfunction

  function automatic bf16_t model_narrow(fp32_t value);
    bf16_t rounded;
    rounded = 16'(bzt_ref_bf16_round(value));
    if (16'(bzt_pool_ref_bf16_round_exact(value)) !== rounded) begin
      report_error($sformatf("reference rounding paths disagree on %h", value));
    end
    return rounded;
  endfunction

  function automatic void note_nan(fp32_t value);
    if (value[30:23] == 8'hFF && value[22:0] != '0) nan_outputs++;
  endfunction

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  task automatic check_outputs();
    pool_beat_t   want_beat;
    pool_result_t want_result;
    int           lanes;

    // Multiply lane
    if (mul_expect.exists(cycle)) begin
      if (mul_valid_out !== 1'b1) report_error("mul: product missing");
      else if (mul_product !== mul_expect[cycle]) begin
        report_error($sformatf("mul: product %h, expected %h", mul_product, mul_expect[cycle]));
      end
      note_nan(mul_product);
      mul_checks++;
      mul_expect.delete(cycle);
    end else if (mul_valid_out !== 1'b0) begin
      report_error("mul: unexpected valid");
    end

    // Scale
    if (scale_expect.exists(cycle)) begin
      want_beat = scale_expect[cycle];
      if (scale_beat.valid !== 1'b1) report_error("scale: beat missing");
      else if (scale_beat.beat !== want_beat.beat) report_error("scale: beat index differs");
      else if (scale_beat.data !== want_beat.data) begin
        for (int lane = 0; lane < Bf16PerBeat; lane++) begin
          if (scale_beat.data[lane*16+:16] !== want_beat.data[lane*16+:16]) begin
            report_error($sformatf(
                         "scale: half-word %0d is %h, expected %h",
                         lane,
                         scale_beat.data[lane*16+:16],
                         want_beat.data[lane*16+:16]
                         ));
            break;
          end
        end
      end
      scale_checks++;
      scale_expect.delete(cycle);
    end else if (scale_beat.valid !== 1'b0) begin
      report_error("scale: unexpected beat");
    end

    // Mac
    if (mac_expect.exists(cycle)) begin
      want_result = mac_expect[cycle];
      lanes = (want_result.format == FMT_BF16) ? Bf16PerBeat : Fp32PerBeat;
      if (result.valid !== 1'b1) begin
        report_error("mac: result missing");
      end else begin
        for (int lane = 0; lane < lanes; lane++) begin
          if (result.lanes[lane] !== want_result.lanes[lane]) begin
            report_error($sformatf(
                         "mac: bag %h beat %0d lane %0d is %h, expected %h",
                         want_result.bag_id,
                         want_result.beat,
                         lane,
                         result.lanes[lane],
                         want_result.lanes[lane]
                         ));
          end
          note_nan(result.lanes[lane]);
        end
      end
      mac_checks++;
      mac_expect.delete(cycle);
    end else if (result.valid !== 1'b0) begin
      report_error("mac: unexpected result");
    end
  endtask

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Inputs of this cycle are set by the caller before step
  task automatic step();
    @(negedge clk);
    cycle++;
    check_outputs();
    mul_valid_in     = 1'b0;
    mul_a            = $urandom();
    mul_b            = $urandom();
    scale_cmd        = '0;
    scale_cmd.weight = $urandom();
    scale_grad       = grad_next.exists(cycle) ? grad_next[cycle] : random_data();
    if (grad_next.exists(cycle)) grad_next.delete(cycle);
    drain      = '0;
    drain.data = random_data();
  endtask

  task automatic drain_expectations();
    while (mul_expect.size() > 0 || scale_expect.size() > 0 || mac_expect.size() > 0 ||
           grad_next.size() > 0) begin
      step();
    end
  endtask

  // -------------------------------------------------------------------------
  // Lanes
  // -------------------------------------------------------------------------

  // Every pair of specials, one a cycle, then random pairs with gaps
  task automatic run_mul();
    foreach (specials[first]) begin
      foreach (specials[second]) begin
        mul_valid_in = 1'b1;
        mul_a = specials[first];
        mul_b = specials[second];
        mul_expect[cycle+MulLatency] = model_mul(mul_a, mul_b);
        step();
      end
    end
    for (int count = 0; count < RandomPairs; count++) begin
      if ($urandom_range(3) == 0) begin
        step();
        continue;
      end
      mul_valid_in = 1'b1;
      mul_a = ($urandom_range(3) == 0) ? pick_special() : $urandom();
      mul_b = ($urandom_range(3) == 0) ? pick_special() : $urandom();
      mul_expect[cycle+MulLatency] = model_mul(mul_a, mul_b);
      step();
    end
    drain_expectations();
  endtask

  // Rounding to BF16: NaN payloads that truncation would turn into infinity,
  // overflow, ties and subnormals
  fp32_t narrow_cases[] = '{
      32'h7F800001,
      32'hFF800001,
      32'h7F80FFFF,
      32'hFFFFFFFF,
      32'h7FC00000,
      32'h7F800000,
      32'hFF800000,
      32'h7F7FFFFF,
      32'hFF7FFFFF,
      32'h7F7F7FFF,
      32'h7F7F8000,
      32'h3F808000,
      32'h3F818000,
      32'h3F808001,
      32'h00008000,
      32'h00018000,
      32'h807FFFFF,
      32'h00000001,
      32'h80000000,
      32'h00000000
  };

  task automatic run_narrow();
    fp32_t value;
    for (int count = 0; count < narrow_cases.size() + RandomPairs; count++) begin
      if (count < narrow_cases.size()) value = narrow_cases[count];
      else if ($urandom_range(3) == 0) value = pick_special() ^ ($urandom() & 32'h0000_FFFF);
      else value = $urandom();
      narrow_in = value;
      #1;
      if (narrow_out !== model_narrow(value)) begin
        report_error($sformatf(
                     "narrow: %h gave %h, expected %h", value, narrow_out, model_narrow(value)));
      end
      if (narrow_out[14:7] == 8'hFF && narrow_out[6:0] != '0 && narrow_out !== Bf16QuietNan) begin
        report_error($sformatf("narrow: NaN %h is not canonical", narrow_out));
      end
      narrow_checks++;
    end
  endtask

  // -------------------------------------------------------------------------
  // Scale: gradients and weights with specials, both formats
  // -------------------------------------------------------------------------

  function automatic data_t special_grad(format_e format, int offset);
    data_t data;
    fp32_t value;
    data = random_data();
    for (int lane = 0; lane < ((format == FMT_BF16) ? Bf16PerBeat : Fp32PerBeat); lane++) begin
      value = specials[(offset+lane)%specials.size()];
      if (format == FMT_BF16) data[lane*16+:16] = value[31:16];
      else data[lane*32+:32] = value;
    end
    return data;
  endfunction

  function automatic data_t model_scale(format_e format, fp32_t weight, data_t grad);
    data_t payload;
    fp32_t product;
    payload = '0;
    if (format == FMT_FP32) begin
      for (int lane = 0; lane < Fp32PerBeat; lane++) begin
        payload[lane*32+:32] = model_mul(weight, grad[lane*32+:32]);
      end
    end else begin
      for (int lane = 0; lane < Bf16PerBeat; lane++) begin
        product = model_mul(weight, {grad[lane*16+:16], 16'h0000});
        payload[lane*16+:16] = model_narrow(product);
      end
    end
    return payload;
  endfunction

  task automatic run_scale();
    pool_beat_t want;
    fp32_t      weight;
    format_e    format;
    for (int round = 0; round < 2 * specials.size() + 200; round++) begin
      format = format_e'(round % 2);
      weight = (round < 2 * specials.size()) ? specials[round/2] : pick_special();
      // Four beats of one update in consecutive cycles
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        scale_cmd.valid = 1'b1;
        scale_cmd.beat = beat_t'(beat);
        scale_cmd.weight = weight;
        scale_cmd.format = format;
        grad_next[cycle+1] = special_grad(format, round + beat);
        want.valid = 1'b1;
        want.beat = beat_t'(beat);
        want.data = model_scale(format, weight, grad_next[cycle+1]);
        scale_expect[cycle+ScaleLatency] = want;
        step();
      end
      if (round % 3 == 0) step();
    end
    drain_expectations();
  endtask

  // -------------------------------------------------------------------------
  // Mac: rows and weights with specials
  // -------------------------------------------------------------------------

  logic [31:0] model_acc[BeatsPerRow][PoolLanes];

  task automatic mac_slot(format_e format, fp32_t weight, int offset, bit first, bit last);
    pool_result_t want;
    fp32_t        element;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      drain.valid     = 1'b1;
      drain.beat      = beat_t'(beat);
      drain.has_data  = 1'b1;
      drain.data      = special_grad(format, offset + beat);
      drain.weight    = weight;
      drain.format    = format;
      drain.direction = DIR_FORWARD;
      drain.first     = first;
      drain.last      = last;
      drain.bag_id    = bag_id;
      drain.status    = ST_OKAY;
      for (int lane = 0; lane < PoolLanes; lane++) begin
        element = (format == FMT_BF16) ? {drain.data[lane*16+:16], 16'h0000} :
                                         drain.data[lane*32+:32];
        model_acc[beat][lane] = bzt_ref_fp32_add(first ? Fp32PosZero : model_acc[beat][lane],
                                                 model_mul(weight, element));
      end
      if (last) begin
        want           = '0;
        want.valid     = 1'b1;
        want.beat      = beat_t'(beat);
        want.format    = format;
        want.direction = DIR_FORWARD;
        want.bag_id    = bag_id;
        for (int lane = 0; lane < PoolLanes; lane++) want.lanes[lane] = model_acc[beat][lane];
        mac_expect[cycle+MacLatency] = want;
      end
      step();
    end
    if (last) bag_id = bag_id + 1'b1;
  endtask

  task automatic run_mac();
    // One slot per special weight, rows of specials
    for (int round = 0; round < 2 * specials.size(); round++) begin
      mac_slot(format_e'(round % 2), specials[round/2], round, 1'b1, 1'b1);
    end
    // Two and three slots, so that infinities of both signs and NaN meet in the sums
    for (int round = 0; round < 200; round++) begin
      mac_slot(format_e'(round % 2), pick_special(), round, 1'b1, 1'b0);
      if (round % 2 == 0) mac_slot(format_e'(round % 2), pick_special(), round + 3, 1'b0, 1'b0);
      mac_slot(format_e'(round % 2), pick_special(), round + 7, 1'b0, 1'b1);
    end
    drain_expectations();
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    mul_valid_in = 1'b0;
    mul_a = '0;
    mul_b = '0;
    narrow_in = '0;
    scale_cmd = '0;
    scale_grad = '0;
    drain = '0;
    if (bzt_pool_ref_env_check() != 0) begin
      $fatal(1, "tb_pool_review_p5: host FP32 multiply is not IEEE RNE with subnormals");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    step();

    $display("tb_pool_review_p5: multiply lane, %0d special pairs and %0d random",
             specials.size() * specials.size(), RandomPairs);
    run_mul();
    $display("tb_pool_review_p5: rounding lane, %0d cases and %0d random", narrow_cases.size(),
             RandomPairs);
    run_narrow();
    $display("tb_pool_review_p5: scale, special weights and gradients in both formats");
    run_scale();
    $display("tb_pool_review_p5: mac, special weights and rows in both formats");
    run_mac();

    $display("tb_pool_review_p5: %0d products, %0d roundings, %0d scaled beats, %0d results",
             mul_checks, narrow_checks, scale_checks, mac_checks);
    $display("tb_pool_review_p5: %0d NaN outputs, each compared with the canonical NaN",
             nan_outputs);
    if (nan_outputs < 100) report_error("too few NaN outputs");
    if (errors == 0) $display("tb_pool_review_p5: PASS");
    else $fatal(1, "tb_pool_review_p5: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
