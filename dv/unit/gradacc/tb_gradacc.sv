// Gradient accumulator test

module tb_gradacc;
  import bzt_pkg::*;

  import "DPI-C" function int unsigned ref_fp32_add(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned ref_fp32_add_exact(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned ref_bf16_add(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int unsigned ref_bf16_add_float(
    input int unsigned row,
    input int unsigned grad
  );
  import "DPI-C" function int ref_env_check();
  import "DPI-C" function int ref_cross_check(
    input int unsigned seed,
    input int count
  );

  localparam int unsigned Fp32PerBeat = DataW / 32;
  localparam int unsigned Bf16PerBeat = DataW / 16;
  localparam int unsigned FP32ManW = 23;
  localparam int unsigned BF16ManW = 7;
  localparam int unsigned RandomBeats = 32000;
  localparam int unsigned CrossChecks = 200000;
  localparam int unsigned MinElementChecks = 200000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam longint WatchdogCycles = 200000;

  logic     clk = 1'b0;
  logic     rst_n = 1'b0;
  acc_in_t  da;
  acc_in_t  mshr;
  logic     mshr_ready;
  acc_out_t acc;

  bzt_gradacc dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .da_i        (da),
      .mshr_i      (mshr),
      .mshr_ready_o(mshr_ready),
      .acc_o       (acc)
  );

  always #5 clk = ~clk;

  // Expected result with what produced it
  typedef struct {
    acc_out_t out;
    format_e  format;
    data_t    row;
    data_t    grad;
    bit       forward;
    bit       poison_from_store;
  } expect_t;

  typedef struct {
    logic [31:0] row;
    logic [31:0] grad;
    logic [31:0] sum;
  } corner_t;

  // Model state
  expect_t expected              [longint];
  data_t   store_data            [BeatsPerRow];
  bit      store_poison          [BeatsPerRow];
  bit      store_valid           [BeatsPerRow];
  acc_in_t da_plan               [          $];
  acc_in_t mshr_pending;
  longint  cycle = 0;
  int      run_cycles = 0;
  bit      in_reset = 1'b1;

  // Counters
  int      errors = 0;
  longint  fp32_checks = 0;
  longint  bf16_checks = 0;
  longint  fp32_cross = 0;
  longint  bf16_cross = 0;
  int      da_beats = 0;
  int      mshr_beats = 0;
  int      mshr_stalls = 0;
  int      forward_beats = 0;
  int      poisoned_forwards = 0;
  int      chains = 0;
  int      resets = 0;
  int      first_cycle_beats = 0;
  int      next_report = 4000;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_gradacc: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Operands
  // -------------------------------------------------------------------------

  function automatic logic [31:0] make_float(int man_bits, bit sign, int unsigned exponent,
                                             logic [31:0] frac);
    logic [31:0] mask;
    mask = (32'd1 << man_bits) - 1;
    return (32'(sign) << (man_bits + 8)) | (32'(exponent & 8'hFF) << man_bits) | (frac & mask);
  endfunction

  function automatic logic [31:0] corner_value(int man_bits);
    logic [31:0] ones;
    ones = (32'd1 << man_bits) - 1;
    case ($urandom_range(
        11
    ))
      0: return make_float(man_bits, 1'($urandom), 0, 0);
      1: return make_float(man_bits, 1'($urandom), 0, 1);
      2: return make_float(man_bits, 1'($urandom), 0, ones);
      3: return make_float(man_bits, 1'($urandom), 1, 0);
      4: return make_float(man_bits, 1'($urandom), 127, 0);
      5: return make_float(man_bits, 1'($urandom), 254, ones);
      6: return make_float(man_bits, 1'($urandom), 254, ones - 1);
      7: return make_float(man_bits, 1'($urandom), 255, 0);
      8: return make_float(man_bits, 1'($urandom), 255, 32'd1 << (man_bits - 1));
      9: return make_float(man_bits, 1'($urandom), 255, $urandom() | 1);
      10: return make_float(man_bits, 1'($urandom), 1, ones);
      default: return make_float(man_bits, 1'($urandom), $urandom_range(254), $urandom());
    endcase
  endfunction

  // Draw one element pair, weighted towards cancellation and the range ends
  function automatic void draw_pair(input int man_bits, output logic [31:0] row,
                                    output logic [31:0] grad);
    int unsigned        mode;
    int                 exponent;
    logic        [31:0] frac;
    logic        [31:0] mask;
    mask = (man_bits == FP32ManW) ? 32'hFFFF_FFFF : 32'h0000_FFFF;
    mode = $urandom_range(99);
    row  = make_float(man_bits, 1'($urandom), $urandom_range(1, 254), $urandom());
    if (mode < 15) begin
      row  = $urandom() & mask;
      grad = $urandom() & mask;
    end else if (mode < 40) begin
      // Close exponents, either sign
      exponent = int'(row[man_bits+:8]) + $urandom_range(6) - 3;
      if (exponent < 0) exponent = 0;
      if (exponent > 254) exponent = 254;
      grad = make_float(man_bits, 1'($urandom), exponent, $urandom());
    end else if (mode < 55) begin
      // Near cancellation: opposite sign, low fraction bits changed
      exponent = int'(row[man_bits+:8]) + $urandom_range(2) - 1;
      if (exponent < 0) exponent = 0;
      if (exponent > 254) exponent = 254;
      frac = row ^ ($urandom() & ((32'd1 << $urandom_range(man_bits)) - 1));
      grad = make_float(man_bits, !row[man_bits+8], exponent, frac);
    end else if (mode < 70) begin
      // Wide exponents
      row  = make_float(man_bits, 1'($urandom), $urandom_range(254), $urandom());
      grad = make_float(man_bits, 1'($urandom), $urandom_range(254), $urandom());
    end else if (mode < 80) begin
      // Subnormal and smallest normal range
      row  = make_float(man_bits, 1'($urandom), $urandom_range(2), $urandom());
      grad = make_float(man_bits, 1'($urandom), $urandom_range(2), $urandom());
    end else if (mode < 88) begin
      // Near overflow, mostly of one sign
      row = make_float(man_bits, 1'($urandom_range(3) == 0), $urandom_range(248, 254), $urandom());
      grad = make_float(man_bits, row[man_bits+8] ^ ($urandom_range(3) == 0),
                        $urandom_range(248, 254), $urandom());
    end else begin
      row = corner_value(man_bits);
      grad = ($urandom_range(1) == 1) ? corner_value(man_bits) :
          make_float(man_bits, 1'($urandom), $urandom_range(254), $urandom());
    end
    if ($urandom_range(1) == 1) begin
      frac = row;
      row  = grad;
      grad = frac;
    end
  endfunction

  function automatic void fill_operands(input format_e format, output data_t row,
                                        output data_t grad);
    logic [31:0] row_element;
    logic [31:0] grad_element;
    if (format == FMT_FP32) begin
      for (int element = 0; element < Fp32PerBeat; element++) begin
        draw_pair(FP32ManW, row_element, grad_element);
        row[element*32+:32]  = row_element;
        grad[element*32+:32] = grad_element;
      end
    end else begin
      for (int element = 0; element < Bf16PerBeat; element++) begin
        draw_pair(BF16ManW, row_element, grad_element);
        row[element*16+:16]  = row_element[15:0];
        grad[element*16+:16] = grad_element[15:0];
      end
    end
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Idle beat with random contents
  function automatic acc_in_t junk_beat(acc_src_e src);
    acc_in_t beat;
    beat         = '0;
    beat.src     = src;
    beat.format  = format_e'($urandom_range(1));
    beat.forward = 1'($urandom);
    beat.beat    = beat_t'($urandom());
    beat.poison  = 1'($urandom);
    beat.row     = random_data();
    beat.grad    = random_data();
    return beat;
  endfunction

  function automatic acc_in_t random_beat(acc_src_e src);
    acc_in_t beat;
    beat         = '0;
    beat.valid   = 1'b1;
    beat.src     = src;
    beat.format  = format_e'($urandom_range(1));
    beat.beat    = beat_t'($urandom_range(BeatsPerRow - 1));
    beat.poison  = ($urandom_range(19) == 0);
    beat.mshr_id = mshr_id_t'($urandom());
    beat.rid     = rid_t'($urandom());
    fill_operands(beat.format, beat.row, beat.grad);
    return beat;
  endfunction

  // -------------------------------------------------------------------------
  // Reference model
  // -------------------------------------------------------------------------

  function automatic expect_t model_beat(acc_in_t beat, bit from_da);
    expect_t        result;
    logic    [31:0] row_element;
    logic    [31:0] grad_element;
    logic    [31:0] sum;
    result.format            = beat.format;
    result.forward           = from_da && beat.forward;
    result.row               = result.forward ? store_data[beat.beat] : beat.row;
    result.grad              = beat.grad;
    result.poison_from_store = result.forward && !beat.poison && store_poison[beat.beat];
    result.out               = '0;
    result.out.valid         = 1'b1;
    result.out.src           = from_da ? ACC_SRC_DATAARR : ACC_SRC_MSHR;
    result.out.beat          = beat.beat;
    result.out.poison        = beat.poison || (result.forward && store_poison[beat.beat]);
    result.out.mshr_id       = beat.mshr_id;
    result.out.rid           = beat.rid;
    if (beat.format == FMT_FP32) begin
      for (int element = 0; element < Fp32PerBeat; element++) begin
        row_element  = result.row[element*32+:32];
        grad_element = result.grad[element*32+:32];
        sum          = ref_fp32_add(row_element, grad_element);
        // Cross-check the host path against the exact integer path
        if (ref_fp32_add_exact(row_element, grad_element) != sum) begin
          report_error($sformatf(
                       "reference paths disagree on FP32 %h + %h", row_element, grad_element));
        end
        fp32_cross++;
        result.out.data[element*32+:32] = sum;
      end
    end else begin
      for (int element = 0; element < Bf16PerBeat; element++) begin
        row_element  = 32'(result.row[element*16+:16]);
        grad_element = 32'(result.grad[element*16+:16]);
        sum          = ref_bf16_add(row_element, grad_element);
        if (ref_bf16_add_float(row_element, grad_element) != sum) begin
          report_error(
              $sformatf(
              "reference paths disagree on BF16 %h + %h", row_element[15:0], grad_element[15:0]));
        end
        bf16_cross++;
        result.out.data[element*16+:16] = sum[15:0];
      end
    end
    return result;
  endfunction

  task automatic compare_result(expect_t want);
    if ($isunknown(acc)) report_error("result has unknown bits");
    if (acc.src !== want.out.src || acc.beat !== want.out.beat ||
        acc.mshr_id !== want.out.mshr_id || acc.rid !== want.out.rid) begin
      report_error($sformatf(
                   "fields src %0d beat %0d mshr %0d rid %0d, expected %0d %0d %0d %0d",
                   acc.src,
                   acc.beat,
                   acc.mshr_id,
                   acc.rid,
                   want.out.src,
                   want.out.beat,
                   want.out.mshr_id,
                   want.out.rid
                   ));
    end
    if (acc.poison !== want.out.poison) begin
      report_error(
          $sformatf(
          "poison %0b expected %0b (forward %0b)", acc.poison, want.out.poison, want.forward));
    end
    if (want.format == FMT_FP32) begin
      for (int element = 0; element < Fp32PerBeat; element++) begin
        if (acc.data[element*32+:32] !== want.out.data[element*32+:32]) begin
          report_error($sformatf(
                       "FP32 element %0d: %h + %h gave %h, expected %h",
                       element,
                       want.row[element*32+:32],
                       want.grad[element*32+:32],
                       acc.data[element*32+:32],
                       want.out.data[element*32+:32]
                       ));
        end
      end
      fp32_checks += longint'(Fp32PerBeat);
    end else begin
      for (int element = 0; element < Bf16PerBeat; element++) begin
        if (acc.data[element*16+:16] !== want.out.data[element*16+:16]) begin
          report_error($sformatf(
                       "BF16 element %0d: %h + %h gave %h, expected %h",
                       element,
                       want.row[element*16+:16],
                       want.grad[element*16+:16],
                       acc.data[element*16+:16],
                       want.out.data[element*16+:16]
                       ));
        end
      end
      bf16_checks += longint'(Bf16PerBeat);
    end
  endtask

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  // Run one cycle from its falling edge: check, drive, predict
  task automatic step(input bit offer_mshr);
    expect_t want;
    bit      took_mshr;

    // Check the output of this cycle
    if (expected.exists(cycle)) begin
      if (acc.valid !== 1'b1) begin
        report_error("result missing");
      end else begin
        compare_result(expected[cycle]);
      end
    end else if (acc.valid !== 1'b0) begin
      report_error($sformatf("unexpected result valid %b", acc.valid));
    end

    // Drive dataarr from its plan
    if (da_plan.size() > 0) begin
      da = da_plan.pop_front();
    end else begin
      da = junk_beat(ACC_SRC_DATAARR);
    end
    if (da.valid && da.forward) da.row = random_data();

    // Offer or hold an mshr beat
    if (!mshr_pending.valid && offer_mshr) mshr_pending = random_beat(ACC_SRC_MSHR);
    mshr = mshr_pending;
    if (!mshr.valid) begin
      mshr = junk_beat(ACC_SRC_MSHR);
    end

    #1;
    if (mshr_ready !== ((run_cycles > 0) && !da.valid)) begin
      report_error($sformatf("mshr_ready %b with dataarr valid %b", mshr_ready, da.valid));
    end
    took_mshr = mshr.valid && mshr_ready;
    if (mshr.valid && !mshr_ready) mshr_stalls++;

    // Predict the beat taken in this cycle
    if (da.valid) begin
      want = model_beat(da, 1'b1);
      expected[cycle+longint'(AccLatency)] = want;
      da_beats++;
      if (want.forward) forward_beats++;
      if (want.poison_from_store) poisoned_forwards++;
      if (run_cycles == 0) first_cycle_beats++;
    end else if (took_mshr) begin
      want = model_beat(mshr, 1'b0);
      expected[cycle+longint'(AccLatency)] = want;
      mshr_beats++;
      mshr_pending.valid = 1'b0;
    end

    // Results leaving now can be forwarded from the next cycle on
    if (expected.exists(cycle)) begin
      want = expected[cycle];
      if (want.out.src == ACC_SRC_DATAARR) begin
        store_data[want.out.beat]   = want.out.data;
        store_poison[want.out.beat] = want.out.poison;
        store_valid[want.out.beat]  = 1'b1;
      end
      expected.delete(cycle);
    end

    @(negedge clk);
    cycle++;
    run_cycles++;
  endtask

  task automatic wait_empty();
    while (da_plan.size() > 0 || mshr_pending.valid || expected.size() > 0) step(1'b0);
  endtask

  // -------------------------------------------------------------------------
  // Dataarr traffic
  // -------------------------------------------------------------------------

  task automatic plan_idle(int cycles);
    acc_in_t idle;
    for (int count = 0; count < cycles; count++) begin
      idle = junk_beat(ACC_SRC_DATAARR);
      da_plan.push_back(idle);
    end
  endtask

  // Queue one row update of four beats
  task automatic plan_row(format_e format, bit forward, bit poison, mshr_id_t mshr_id, rid_t rid);
    acc_in_t beat;
    for (int index = 0; index < BeatsPerRow; index++) begin
      beat         = random_beat(ACC_SRC_DATAARR);
      beat.format  = format;
      beat.forward = forward;
      beat.beat    = beat_t'(index);
      beat.poison  = poison;
      beat.mshr_id = mshr_id;
      beat.rid     = rid;
      fill_operands(format, beat.row, beat.grad);
      da_plan.push_back(beat);
    end
  endtask

  // Queue a chain of updates to one row, each after the previous one
  task automatic plan_chain(format_e format, int links, logic [4:0] poison_links, int max_gap);
    mshr_id_t mshr_id;
    mshr_id = mshr_id_t'($urandom());
    for (int link = 0; link < links; link++) begin
      if (link > 0 && max_gap > 0) plan_idle($urandom_range(max_gap));
      plan_row(format, link > 0, poison_links[link], mshr_id, rid_t'($urandom()));
    end
    chains++;
  endtask

  // Choose what dataarr sends next when its plan runs dry
  task automatic plan_random();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 25) begin
      plan_idle($urandom_range(1, 4));
    end else if (choice < 55) begin
      plan_row(format_e'($urandom_range(1)), 1'b0, $urandom_range(19) == 0, mshr_id_t'($urandom()),
               rid_t'($urandom()));
    end else if (choice < 65) begin
      // Lone beats in any order
      for (int count = $urandom_range(1, 3); count > 0; count--) begin
        da_plan.push_back(random_beat(ACC_SRC_DATAARR));
      end
    end else begin
      plan_chain(format_e'($urandom_range(1)), $urandom_range(2, 5), ($urandom_range(3
                 ) == 0) ? 5'($urandom()) : 5'b0, ($urandom_range(2) == 0) ? 3 : 0);
    end
  endtask

  // -------------------------------------------------------------------------
  // Directed corners
  // -------------------------------------------------------------------------

  // Sums worked by hand, to check the reference and then the design
  corner_t fp32_corners[] = '{
      '{32'h3F800000, 32'h33800000, 32'h3F800000},  // tie, stays even
      '{32'h3F800001, 32'h33800000, 32'h3F800002},  // tie, rounds up to even
      '{32'h3F800000, 32'hB3000000, 32'h3F800000},  // tie below one
      '{32'h3F800000, 32'hB3800000, 32'h3F7FFFFF},
      '{32'h3F800000, 32'h33800001, 32'h3F800001},  // just above a tie
      '{32'h3F800000, 32'h337FFFFF, 32'h3F800000},  // just below a tie
      '{32'h4B800000, 32'h3F800000, 32'h4B800000},
      '{32'h4B800001, 32'h3F800000, 32'h4B800002},
      '{32'h4B7FFFFF, 32'h3F000000, 32'h4B800000},
      '{32'h4B7FFFFF, 32'h3F800000, 32'h4B800000},
      '{32'h00000001, 32'h00000001, 32'h00000002},  // subnormal sums
      '{32'h007FFFFF, 32'h00000001, 32'h00800000},
      '{32'h00400000, 32'h00400000, 32'h00800000},
      '{32'h80000001, 32'h80000001, 32'h80000002},
      '{32'h807FFFFF, 32'h80000001, 32'h80800000},
      '{32'h00800001, 32'h80800000, 32'h00000001},  // cancellation into subnormal
      '{32'h01000000, 32'h80FFFFFF, 32'h00000001},
      '{32'h00FFFFFF, 32'h80800000, 32'h007FFFFF},
      '{32'h00800000, 32'h80000001, 32'h007FFFFF},  // normal to subnormal
      '{32'h00800000, 32'h00800000, 32'h01000000},
      '{32'h3F800000, 32'hBF800000, 32'h00000000},  // full cancellation
      '{32'hBF800000, 32'h3F800000, 32'h00000000},
      '{32'h00000005, 32'h80000005, 32'h00000000},
      '{32'h80000000, 32'h80000000, 32'h80000000},  // signed zeros
      '{32'h80000000, 32'h00000000, 32'h00000000},
      '{32'h00000000, 32'h80000000, 32'h00000000},
      '{32'h80000000, 32'h3F800000, 32'h3F800000},
      '{32'hBF800000, 32'h80000000, 32'hBF800000},
      '{32'h80000000, 32'h80000001, 32'h80000001},
      '{32'h7F7FFFFF, 32'h7F7FFFFF, 32'h7F800000},  // overflow
      '{32'h7F7FFFFF, 32'h73000000, 32'h7F800000},
      '{32'h7F7FFFFF, 32'h72FFFFFF, 32'h7F7FFFFF},
      '{32'hFF7FFFFF, 32'hF3000000, 32'hFF800000},
      '{32'h7F7FFFFE, 32'h73000000, 32'h7F7FFFFE},  // largest finite
      '{32'h7F7FFFFE, 32'h73800000, 32'h7F7FFFFF},
      '{32'h7F7FFFFF, 32'h00000001, 32'h7F7FFFFF},
      '{32'h7F800000, 32'h3F800000, 32'h7F800000},  // infinities
      '{32'hFF800000, 32'h3F800000, 32'hFF800000},
      '{32'h7F800000, 32'h7F800000, 32'h7F800000},
      '{32'h7F800000, 32'hFF800000, 32'h7FC00000},
      '{32'hFF800000, 32'h7F800000, 32'h7FC00000},
      '{32'h7F800000, 32'hFF7FFFFF, 32'h7F800000},
      '{32'h7FC00000, 32'h3F800000, 32'h7FC00000},  // NaN in
      '{32'h7F800001, 32'h3F800000, 32'h7FC00000},
      '{32'hFFFFFFFF, 32'h7F800000, 32'h7FC00000},
      '{32'h3F800000, 32'h7FA00000, 32'h7FC00000},
      '{32'h3F800000, 32'h00000001, 32'h3F800000},  // far apart
      '{32'h3FFFFFFF, 32'h3FFFFFFF, 32'h407FFFFF},  // carry out
      '{32'h3F800000, 32'h3F800000, 32'h40000000},
      '{32'hC0400000, 32'h40000000, 32'hBF800000},
      '{32'h3F800000, 32'hBF7FFFFF, 32'h33800000}
  };

  corner_t bf16_corners[] = '{
      '{32'h3F80, 32'h3B80, 32'h3F80},  // tie, stays even
      '{32'h3F81, 32'h3B80, 32'h3F82},  // tie, rounds up to even
      '{32'h3F80, 32'hBB00, 32'h3F80},  // tie below one
      '{32'h3F80, 32'hBB80, 32'h3F7F},
      '{32'h3F80, 32'h3B81, 32'h3F81},  // just above a tie
      '{32'h4380, 32'h3F80, 32'h4380},
      '{32'h4381, 32'h3F80, 32'h4382},
      '{32'h437F, 32'h3F00, 32'h4380},
      '{32'h0001, 32'h0001, 32'h0002},  // subnormal sums
      '{32'h007F, 32'h0001, 32'h0080},
      '{32'h0040, 32'h0040, 32'h0080},
      '{32'h8001, 32'h8001, 32'h8002},
      '{32'h807F, 32'h8001, 32'h8080},
      '{32'h0081, 32'h8080, 32'h0001},  // cancellation into subnormal
      '{32'h00FF, 32'h8080, 32'h007F},
      '{32'h0080, 32'h8001, 32'h007F},  // normal to subnormal
      '{32'h3F80, 32'hBF80, 32'h0000},  // full cancellation
      '{32'h0005, 32'h8005, 32'h0000},
      '{32'h8000, 32'h8000, 32'h8000},  // signed zeros
      '{32'h8000, 32'h0000, 32'h0000},
      '{32'h0000, 32'h8000, 32'h0000},
      '{32'h8000, 32'h8001, 32'h8001},
      '{32'h7F7F, 32'h7F7F, 32'h7F80},  // overflow
      '{32'h7F7F, 32'h7B00, 32'h7F80},
      '{32'h7F7F, 32'h7AFF, 32'h7F7F},
      '{32'hFF7F, 32'hFB00, 32'hFF80},
      '{32'h7F7E, 32'h7B00, 32'h7F7E},  // largest finite
      '{32'h7F7E, 32'h7B80, 32'h7F7F},
      '{32'h7F80, 32'h3F80, 32'h7F80},  // infinities
      '{32'hFF80, 32'h3F80, 32'hFF80},
      '{32'h7F80, 32'hFF80, 32'h7FC0},
      '{32'hFF80, 32'h7F80, 32'h7FC0},
      '{32'h7FC0, 32'h3F80, 32'h7FC0},  // NaN in
      '{32'h7F81, 32'h3F80, 32'h7FC0},
      '{32'hFFFF, 32'h7F80, 32'h7FC0},
      '{32'h3F80, 32'h0001, 32'h3F80},  // far apart
      '{32'h3F80, 32'h3F80, 32'h4000},
      '{32'hC040, 32'h4000, 32'hBF80}
  };

  // Check the reference against the sums worked by hand
  task automatic check_corner_table();
    foreach (fp32_corners[index]) begin
      if (ref_fp32_add(
              fp32_corners[index].row, fp32_corners[index].grad
          ) != fp32_corners[index].sum || ref_fp32_add_exact(
              fp32_corners[index].row, fp32_corners[index].grad
          ) != fp32_corners[index].sum) begin
        report_error($sformatf("reference FP32 corner %0d disagrees with its table", index));
      end
    end
    foreach (bf16_corners[index]) begin
      if (ref_bf16_add(
              bf16_corners[index].row, bf16_corners[index].grad
          ) != bf16_corners[index].sum || ref_bf16_add_float(
              bf16_corners[index].row, bf16_corners[index].grad
          ) != bf16_corners[index].sum) begin
        report_error($sformatf("reference BF16 corner %0d disagrees with its table", index));
      end
    end
  endtask

  // Rotate every corner through every element position, on both ports
  task automatic run_corners(format_e format, bit swap_operands, acc_src_e src);
    int      count;
    int      per_beat;
    acc_in_t beat;
    corner_t corner;
    count    = (format == FMT_FP32) ? fp32_corners.size() : bf16_corners.size();
    per_beat = (format == FMT_FP32) ? Fp32PerBeat : Bf16PerBeat;
    for (int shift = 0; shift < count; shift++) begin
      beat = random_beat(src);
      beat.format = format;
      beat.poison = 1'b0;
      for (int element = 0; element < per_beat; element++) begin
        corner = (format == FMT_FP32) ? fp32_corners[(shift+element)%count] :
                                        bf16_corners[(shift+element)%count];
        if (swap_operands) corner = '{corner.grad, corner.row, corner.sum};
        if (format == FMT_FP32) begin
          beat.row[element*32+:32]  = corner.row;
          beat.grad[element*32+:32] = corner.grad;
        end else begin
          beat.row[element*16+:16]  = corner.row[15:0];
          beat.grad[element*16+:16] = corner.grad[15:0];
        end
      end
      if (src == ACC_SRC_DATAARR) begin
        da_plan.push_back(beat);
        step(1'b0);
      end else begin
        while (mshr_pending.valid) step(1'b0);
        mshr_pending = beat;
        step(1'b0);
      end
    end
    wait_empty();
  endtask

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------

  // Assert reset in the middle of a cycle and drop everything in flight
  task automatic reset_mid_traffic(int cycles);
    #2;
    rst_n = 1'b0;
    #1;
    if (acc.valid !== 1'b0 || mshr_ready !== 1'b0) report_error("outputs active in reset");
    expected.delete();
    da_plan.delete();
    mshr_pending.valid = 1'b0;
    foreach (store_valid[index]) store_valid[index] = 1'b0;
    da.valid   = 1'b0;
    mshr.valid = 1'b0;
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      cycle++;
      if (acc.valid !== 1'b0 || mshr_ready !== 1'b0) report_error("outputs active in reset");
    end
    rst_n = 1'b1;
    run_cycles = 0;
    resets++;
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    int mismatches;
    da = '0;
    mshr = '0;
    mshr_pending = '0;
    foreach (store_valid[index]) store_valid[index] = 1'b0;

    // Check the reference itself first
    if (ref_env_check() != 0) $fatal(1, "tb_gradacc: host FP32 addition is not IEEE RNE");
    mismatches = ref_cross_check($urandom(), CrossChecks);
    $display("tb_gradacc: reference cross-check of %0d pairs per format, %0d mismatches",
             CrossChecks, mismatches);
    if (mismatches != 0) report_error("reference paths disagree");
    check_corner_table();

    // Leave reset with a beat in the first cycle on each port
    repeat (3) @(negedge clk);
    cycle = 3;
    rst_n = 1'b1;
    run_cycles = 0;
    da_plan.push_back(random_beat(ACC_SRC_DATAARR));
    mshr_pending = random_beat(ACC_SRC_MSHR);
    wait_empty();

    // Directed corners in every position, on both ports, operands both ways
    $display("tb_gradacc: directed corners, %0d FP32 and %0d BF16 pairs", fp32_corners.size(),
             bf16_corners.size());
    run_corners(FMT_FP32, 1'b0, ACC_SRC_DATAARR);
    run_corners(FMT_BF16, 1'b0, ACC_SRC_DATAARR);
    run_corners(FMT_FP32, 1'b1, ACC_SRC_MSHR);
    run_corners(FMT_BF16, 1'b1, ACC_SRC_MSHR);

    // Directed chains: clean, poisoned first, poisoned middle, with gaps
    $display("tb_gradacc: directed forwarding chains");
    plan_chain(FMT_FP32, 5, 5'b00000, 0);
    plan_chain(FMT_BF16, 5, 5'b00000, 0);
    plan_chain(FMT_FP32, 3, 5'b00001, 0);
    plan_chain(FMT_BF16, 4, 5'b00001, 0);
    plan_chain(FMT_FP32, 5, 5'b00100, 0);
    plan_chain(FMT_BF16, 2, 5'b00001, 3);
    plan_chain(FMT_FP32, 4, 5'b00000, 3);
    while (da_plan.size() > 0) step($urandom_range(1) == 1);
    wait_empty();

    // Random traffic with two resets in the middle of it
    $display("tb_gradacc: %0d random dataarr beats with mshr traffic", RandomBeats);
    while (da_beats < RandomBeats) begin
      if (da_plan.size() == 0) plan_random();
      step($urandom_range(2) != 0);
      if (da_beats >= next_report) begin
        next_report += 4000;
        $display("tb_gradacc: %0d dataarr and %0d mshr beats, %0d FP32 and %0d BF16 checks",
                 da_beats, mshr_beats, fp32_checks, bf16_checks);
      end
      if (resets < 2 && da_beats > (resets + 1) * (RandomBeats / 3)) begin
        reset_mid_traffic($urandom_range(1, 4));
        da_plan.push_back(random_beat(ACC_SRC_DATAARR));
        mshr_pending = random_beat(ACC_SRC_MSHR);
      end
    end
    wait_empty();

    $display(
        "tb_gradacc: %0d dataarr beats (%0d forwarded, %0d in %0d chains poisoned by the forward)",
        da_beats, forward_beats, poisoned_forwards, chains);
    $display("tb_gradacc: %0d mshr beats, %0d stall cycles, %0d resets, %0d first-cycle beats",
             mshr_beats, mshr_stalls, resets, first_cycle_beats);
    $display("tb_gradacc: %0d FP32 and %0d BF16 element checks, %0d and %0d reference cross-checks",
             fp32_checks, bf16_checks, fp32_cross, bf16_cross);

    if (fp32_checks < longint'(MinElementChecks) || bf16_checks < longint'(MinElementChecks)) begin
      report_error("too few element checks");
    end
    if (forward_beats < 2000 || poisoned_forwards < 50 || mshr_stalls < 1000 ||
        resets < 2 || first_cycle_beats < 3) begin
      report_error("too little traffic of some kind");
    end
    if (errors == 0) $display("tb_gradacc: PASS");
    else $fatal(1, "tb_gradacc: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
