// Pooling accumulate loop test

module tb_pool_mac;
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
  import "DPI-C" function int bzt_pool_ref_env_check();
  import "DPI-C" function int bzt_pool_ref_cross_check(
    input int unsigned seed,
    input int count
  );

  localparam int unsigned RandomSlots = 24000;
  localparam int unsigned CrossChecks = 200000;
  localparam int unsigned MaxGapSweep = 6;
  localparam int unsigned MaxBagGapSweep = 9;
  localparam int unsigned LongBagSlots = 600;
  localparam int unsigned MaxErrorsShown = 20;
  localparam longint WatchdogCycles = 400000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  pool_drain_t  drain;
  pool_result_t result;

  bzt_pool_mac dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .drain_i (drain),
      .result_o(result)
  );

  always #5 clk = ~clk;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] product;
  } corner_t;

  // Value profiles of a bag
  typedef enum int {
    PROFILE_PLAIN,
    PROFILE_CORNERS,
    PROFILE_ORDER,
    PROFILE_CANCEL,
    PROFILE_TIES
  } profile_e;

  // Model state
  pool_result_t        expected               [longint];
  pool_drain_t         plan                   [               $];
  logic         [31:0] model_acc              [     BeatsPerRow] [PoolLanes];
  logic         [31:0] previous_element       [       PoolLanes];
  longint              cycle = 0;
  bit                  in_reset = 1'b1;

  // Counters
  int                  errors = 0;
  longint              lane_checks = 0;
  longint              products = 0;
  longint              nan_products = 0;
  longint              inf_products = 0;
  longint              subnormal_products = 0;
  longint              zero_products = 0;
  longint              nan_sums = 0;
  longint              subnormal_sums = 0;
  longint              cancel_zero_sums = 0;
  int                  slots = 0;
  int                  empty_slots = 0;
  int                  forward_bags = 0;
  int                  backward_bags = 0;
  int                  single_bags = 0;
  int                  long_bags = 0;
  int                  all_empty_bags = 0;
  int                  results_seen = 0;
  int                  resets = 0;
  int                  first_cycle_slots = 0;
  int                  gap_count              [0:MaxBagGapSweep];
  int                  next_report = 4000;
  bag_id_t             next_bag_id = '0;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_mac: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // -------------------------------------------------------------------------
  // Values
  // -------------------------------------------------------------------------

  function automatic logic [31:0] make_fp32(bit sign, int unsigned exponent, logic [22:0] man);
    return {sign, 8'(exponent), man};
  endfunction

  function automatic logic [31:0] random_corner();
    case ($urandom_range(
        13
    ))
      0: return make_fp32(1'($urandom), 0, 23'($urandom()));
      1: return make_fp32(1'($urandom), 0, 23'd1);
      2: return make_fp32(1'($urandom), 0, '0);
      3: return make_fp32(1'($urandom), 255, '0);
      4: return make_fp32(1'($urandom), 255, 23'h40_0000);
      5: return make_fp32(1'($urandom), 255, 23'($urandom()) | 23'd1);
      6: return make_fp32(1'($urandom), 254, '1);
      7: return make_fp32(1'($urandom), $urandom_range(250, 254), 23'($urandom()));
      8: return make_fp32(1'($urandom), $urandom_range(1, 24), 23'($urandom()));
      9: return make_fp32(1'($urandom), 1, '0);
      10: return make_fp32(1'($urandom), 127, '0);
      11: return make_fp32(1'($urandom), $urandom_range(1, 254), 23'($urandom()));
      12: return make_fp32(1'($urandom), 0, '1);
      default: return make_fp32(1'($urandom), 126, 23'($urandom()));
    endcase
  endfunction

  // Significand (2j + 1) x 2^shift in [2^23, 2^24), so that products of two
  // such values fall exactly on a rounding tie or on a representable value
  function automatic logic [22:0] tie_mantissa(int unsigned shift);
    logic [23:0] significand;
    significand = {1'b1, 23'($urandom())};
    significand = (significand >> shift) << shift;
    significand[shift] = 1'b1;
    return significand[22:0];
  endfunction

  function automatic logic [31:0] draw_value(profile_e profile, bit is_weight, format_e format);
    int unsigned choice;
    logic [31:0] spread[9];
    choice = $urandom_range(999);
    case (profile)
      PROFILE_CORNERS: begin
        if (choice < 500) return random_corner();
      end
      PROFILE_ORDER: begin
        // Few values far apart, so that the order of the sums decides the bits
        spread = '{
            32'h4B800000,
            32'hCB800000,
            32'h3F800000,
            32'hBF800000,
            32'h33800000,
            32'h34400000,
            32'h4B000000,
            32'h3F800001,
            32'h33000000
        };
        if (is_weight) return ($urandom_range(3) == 0) ? 32'hBF800000 : 32'h3F800000;
        return spread[$urandom_range(8)];
      end
      PROFILE_CANCEL: begin
        if (is_weight) return ($urandom_range(1) == 0) ? 32'h3F800000 : 32'hBF800000;
        if (choice < 300)
          return make_fp32(1'($urandom), $urandom_range(120, 134), 23'($urandom()) & 23'h7F_0000);
      end
      PROFILE_TIES: begin
        if (is_weight)
          return make_fp32(
              1'($urandom), $urandom_range(120, 134), tie_mantissa((format == FMT_BF16) ? 7 : 12)
          );
        if (format == FMT_FP32)
          return make_fp32(1'($urandom), $urandom_range(120, 134), tie_mantissa(11));
        return make_fp32(1'($urandom), $urandom_range(120, 134), tie_mantissa(16));
      end
      default: begin
        if (choice < 3) return random_corner();
      end
    endcase
    if (choice < 970) begin
      return make_fp32(1'($urandom), $urandom_range(118, 136), 23'($urandom()));
    end
    return make_fp32(1'($urandom), $urandom_range(90, 164), 23'($urandom()));
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Element of lane i, widened to FP32
  function automatic logic [31:0] lane_element(data_t data, format_e format, int lane);
    if (format == FMT_BF16) return {data[lane*16+:16], 16'h0000};
    if (lane < Fp32PerBeat) return data[lane*32+:32];
    return '0;
  endfunction

  function automatic int lanes_used(format_e format);
    return (format == FMT_BF16) ? Bf16PerBeat : Fp32PerBeat;
  endfunction

  // Fill a beat with the profile's elements, some lanes cancelling the
  // element of the previous slot
  function automatic data_t draw_beat(profile_e profile, format_e format);
    data_t        data;
    logic  [31:0] element;
    data = random_data();
    for (int lane = 0; lane < lanes_used(format); lane++) begin
      element = draw_value(profile, 1'b0, format);
      if (profile == PROFILE_CANCEL && $urandom_range(2) == 0) begin
        element = previous_element[lane] ^ 32'h8000_0000;
      end
      previous_element[lane] = element;
      if (format == FMT_BF16) data[lane*16+:16] = element[31:16];
      else data[lane*32+:32] = element;
    end
    return data;
  endfunction

  // -------------------------------------------------------------------------
  // Reference model
  // -------------------------------------------------------------------------

  function automatic logic [31:0] model_product(logic [31:0] weight, logic [31:0] element);
    logic [31:0] product;
    product = bzt_ref_fp32_mul(weight, element);
    if (bzt_pool_ref_fp32_mul_exact(weight, element) !== product) begin
      report_error($sformatf("reference multiply paths disagree on %h x %h", weight, element));
    end
    products++;
    if (product == Fp32QuietNan) nan_products++;
    else if (product[30:0] == 31'h7F80_0000) inf_products++;
    else if (product[30:0] == '0) zero_products++;
    else if (product[30:23] == '0) subnormal_products++;
    return product;
  endfunction

  // Take one drain beat into the model and predict its result
  function automatic void model_beat(pool_drain_t beat);
    pool_result_t want;
    logic [31:0] element;
    logic [31:0] product;
    logic [31:0] base;
    logic [31:0] sum;
    for (int lane = 0; lane < PoolLanes; lane++) begin
      if (lane >= lanes_used(beat.format)) begin
        model_acc[beat.beat][lane] = 'x;
        continue;
      end
      element = lane_element(beat.data, beat.format, lane);
      product = beat.has_data ? model_product(beat.weight, element) : Fp32NegZero;
      base    = beat.first ? Fp32PosZero : model_acc[beat.beat][lane];
      sum     = bzt_ref_fp32_add(base, product);
      if (sum == Fp32QuietNan) nan_sums++;
      else if (sum == Fp32PosZero && product[30:0] != '0) cancel_zero_sums++;
      else if (sum[30:23] == '0 && sum[22:0] != '0) subnormal_sums++;
      model_acc[beat.beat][lane] = sum;
    end
    if (!beat.last) return;
    if (beat.direction == DIR_BACKWARD && beat.beat != '0) return;
    want           = '0;
    want.valid     = 1'b1;
    want.beat      = beat.beat;
    want.format    = beat.format;
    want.direction = beat.direction;
    want.bag_id    = beat.bag_id;
    want.status    = beat.status;
    if (beat.direction == DIR_FORWARD) begin
      for (int lane = 0; lane < PoolLanes; lane++) want.lanes[lane] = model_acc[beat.beat][lane];
    end
    expected[cycle+longint'(MacLatency)] = want;
  endfunction

  task automatic compare_result(pool_result_t want);
    int lanes;
    int shown;
    if (result.beat !== want.beat || result.format !== want.format ||
        result.direction !== want.direction || result.bag_id !== want.bag_id ||
        result.status !== want.status) begin
      report_error($sformatf(
                   "result beat %0d format %0d direction %0d bag %h status %0d, expected %0d %0d %0d %h %0d",
                   result.beat,
                   result.format,
                   result.direction,
                   result.bag_id,
                   result.status,
                   want.beat,
                   want.format,
                   want.direction,
                   want.bag_id,
                   want.status
                   ));
    end
    lanes = (want.direction == DIR_BACKWARD) ? PoolLanes : lanes_used(want.format);
    shown = 0;
    for (int lane = 0; lane < lanes; lane++) begin
      if (result.lanes[lane] !== want.lanes[lane]) begin
        if (shown < 4) begin
          report_error($sformatf(
                       "bag %h beat %0d %s lane %0d: %h, expected %h",
                       want.bag_id,
                       want.beat,
                       want.format.name(),
                       lane,
                       result.lanes[lane],
                       want.lanes[lane]
                       ));
        end
        shown++;
      end
      lane_checks++;
    end
  endtask

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------

  function automatic pool_drain_t idle_beat();
    pool_drain_t beat;
    beat           = '0;
    beat.beat      = beat_t'($urandom());
    beat.has_data  = 1'($urandom);
    beat.data      = random_data();
    beat.weight    = $urandom();
    beat.format    = format_e'($urandom_range(1));
    beat.direction = direction_e'($urandom_range(1));
    beat.first     = 1'($urandom);
    beat.last      = 1'($urandom);
    beat.bag_id    = bag_id_t'($urandom());
    beat.status    = status_e'($urandom_range(3));
    return beat;
  endfunction

  // Run one cycle from its falling edge: check, drive, predict
  task automatic step();
    if ($isunknown(result.valid)) report_error("result valid unknown");
    if (expected.exists(cycle)) begin
      if (result.valid !== 1'b1) begin
        report_error(
            $sformatf(
            "result of bag %h beat %0d missing", expected[cycle].bag_id, expected[cycle].beat));
      end else begin
        compare_result(expected[cycle]);
        results_seen++;
      end
      expected.delete(cycle);
    end else if (result.valid !== 1'b0) begin
      report_error($sformatf("unexpected result of bag %h beat %0d", result.bag_id, result.beat));
    end

    if (plan.size() > 0) drain = plan.pop_front();
    else drain = idle_beat();
    if (drain.valid) model_beat(drain);

    @(negedge clk);
    cycle++;
  endtask

  task automatic wait_empty();
    while (plan.size() > 0 || expected.size() > 0) step();
  endtask

  // -------------------------------------------------------------------------
  // Drain traffic
  // -------------------------------------------------------------------------

  task automatic plan_idle(int cycles);
    for (int count = 0; count < cycles; count++) plan.push_back(idle_beat());
  endtask

  // Four beats of one slot. Status is the bag's on its last slot only.
  task automatic plan_slot(format_e format, direction_e direction, bit first, bit last,
                           bag_id_t bag_id, status_e status, bit has_data, profile_e profile);
    pool_drain_t beat;
    logic [31:0] weight;
    weight = draw_value(profile, 1'b1, format);
    for (int index = 0; index < BeatsPerRow; index++) begin
      beat           = idle_beat();
      beat.valid     = 1'b1;
      beat.beat      = beat_t'(index);
      beat.has_data  = has_data;
      beat.weight    = weight;
      beat.format    = format;
      beat.direction = direction;
      beat.first     = first;
      beat.last      = last;
      beat.bag_id    = bag_id;
      if (last) beat.status = status;
      if (has_data) beat.data = draw_beat(profile, format);
      plan.push_back(beat);
    end
    slots++;
    if (!has_data) empty_slots++;
  endtask

  function automatic int draw_gap();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 60) return 0;
    if (choice < 85) return $urandom_range(1, 3);
    if (choice < 95) return $urandom_range(4, 12);
    return $urandom_range(13, 100);
  endfunction

  // One bag; gaps of -1 are drawn at random
  task automatic plan_bag(int length, format_e format, direction_e direction, int slot_gap,
                          int empty_percent, profile_e profile);
    bag_id_t bag_id;
    status_e status;
    bit      has_data;
    bit      any_data;
    int      gap;
    bag_id      = next_bag_id;
    next_bag_id = next_bag_id + 1'b1;
    status      = status_e'($urandom_range(5) < 3 ? 0 : $urandom_range(1, 2));
    any_data    = 1'b0;
    for (int index = 0; index < length; index++) begin
      has_data = (direction == DIR_FORWARD) && ($urandom_range(99) >= empty_percent);
      any_data |= has_data;
      plan_slot(format, direction, index == 0, index == length - 1, bag_id, status, has_data,
                profile);
      if (index < length - 1) begin
        gap = (slot_gap < 0) ? draw_gap() : slot_gap;
        if (gap <= MaxBagGapSweep) gap_count[gap]++;
        plan_idle(gap);
      end
    end
    if (direction == DIR_FORWARD) forward_bags++;
    else backward_bags++;
    if (length == 1) single_bags++;
    if (length >= LongBagSlots) long_bags++;
    if (direction == DIR_FORWARD && !any_data) all_empty_bags++;
  endtask

  function automatic profile_e draw_profile();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 55) return PROFILE_PLAIN;
    if (choice < 70) return PROFILE_CORNERS;
    if (choice < 80) return PROFILE_ORDER;
    if (choice < 90) return PROFILE_CANCEL;
    return PROFILE_TIES;
  endfunction

  function automatic int draw_length();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 35) return 1;
    if (choice < 60) return $urandom_range(2, 8);
    if (choice < 95) return $urandom_range(9, 64);
    return $urandom_range(65, 200);
  endfunction

  task automatic plan_random_bag();
    direction_e direction;
    profile_e   profile;
    int         length;
    direction = ($urandom_range(9) == 0) ? DIR_BACKWARD : DIR_FORWARD;
    profile   = draw_profile();
    length    = draw_length();
    // Keep corner-heavy bags short, since NaN and infinity stick
    if (profile == PROFILE_CORNERS && length > 4) length = $urandom_range(1, 4);
    plan_bag(length, format_e'($urandom_range(1)), direction, -1, ($urandom_range(9) == 0) ? 60 : 5,
             profile);
    plan_idle(draw_gap());
  endtask

  // -------------------------------------------------------------------------
  // Directed cases
  // -------------------------------------------------------------------------

  // Products checked against NumPy float32, operands in FP32
  corner_t product_corners[] = '{
      '{32'h3F800000, 32'h3F800000, 32'h3F800000},
      '{32'h3F800800, 32'h3F800800, 32'h3F801000},  // tie, stays even
      '{32'h3F400800, 32'h3FC01000, 32'h3F901200},  // tie, stays even
      '{32'h3F401800, 32'h3FC01000, 32'h3F901E02},  // tie, rounds up to even
      '{32'h3F200800, 32'h3FE03000, 32'h3F8C2502},
      '{32'h3F7FF800, 32'h3FFFF000, 32'h3FFFE800},
      '{32'h3F000800, 32'h3FFFF000, 32'h3F7FFFFF},
      '{32'h3F800001, 32'h3F800001, 32'h3F800002},
      '{32'h3FFFFFFF, 32'h3FFFFFFF, 32'h407FFFFE},
      '{32'h40400000, 32'h3EAAAAAB, 32'h3F800000},
      '{32'h00000001, 32'h3F800000, 32'h00000001},  // subnormal operands and results
      '{32'h00000001, 32'h3F000000, 32'h00000000},
      '{32'h00000003, 32'h3F000000, 32'h00000002},
      '{32'h00800000, 32'h3F000000, 32'h00400000},
      '{32'h00FFFFFF, 32'h3F000000, 32'h00800000},
      '{32'h00FFFFFD, 32'h3F000000, 32'h007FFFFE},
      '{32'h007FFFFF, 32'h40000000, 32'h00FFFFFE},
      '{32'h00000001, 32'h4B000000, 32'h00800000},
      '{32'h1F800000, 32'h1F800000, 32'h00200000},
      '{32'h20000000, 32'h1F400000, 32'h00300000},
      '{32'h00000001, 32'h00000001, 32'h00000000},  // underflow to zero
      '{32'h80000001, 32'h00000001, 32'h80000000},
      '{32'h7F7FFFFF, 32'h40000000, 32'h7F800000},  // overflow
      '{32'h7F7FFFFF, 32'h3F800000, 32'h7F7FFFFF},
      '{32'h7F7FFFFF, 32'hC0000000, 32'hFF800000},
      '{32'h7F7FFFFF, 32'h3F800001, 32'h7F800000},
      '{32'h5F800000, 32'h5F800000, 32'h7F800000},
      '{32'h5F7FFFFF, 32'h5F800000, 32'h7F7FFFFF},
      '{32'h7F7FFFFF, 32'h00000001, 32'h34FFFFFF},
      '{32'h7F800000, 32'h00000000, 32'h7FC00000},  // infinity and zero
      '{32'h00000000, 32'h7F800000, 32'h7FC00000},
      '{32'hFF800000, 32'h80000000, 32'h7FC00000},
      '{32'h7F800000, 32'hC0000000, 32'hFF800000},  // infinity and nonzero
      '{32'hFF800000, 32'hFF800000, 32'h7F800000},
      '{32'h7F800000, 32'h00000001, 32'h7F800000},
      '{32'h7FC00000, 32'h3F800000, 32'h7FC00000},  // NaN in
      '{32'h7F800001, 32'h3F800000, 32'h7FC00000},
      '{32'hFFC00000, 32'h00000000, 32'h7FC00000},
      '{32'h3F800000, 32'hFFFFFFFF, 32'h7FC00000},
      '{32'h7FC00000, 32'h7F800000, 32'h7FC00000},
      '{32'h00000000, 32'hC0A00000, 32'h80000000},  // signed zeros
      '{32'h80000000, 32'hC0A00000, 32'h00000000},
      '{32'h00000000, 32'h00000001, 32'h00000000},
      '{32'h80000000, 32'h80000000, 32'h00000000},
      '{32'h80000000, 32'h7F7FFFFF, 32'h80000000},
      '{32'h3F800000, 32'hBF800000, 32'hBF800000},
      '{32'hBF800000, 32'hBF800000, 32'h3F800000}
  };

  task automatic check_corner_table();
    foreach (product_corners[index]) begin
      if (bzt_ref_fp32_mul(
              product_corners[index].a, product_corners[index].b
          ) != product_corners[index].product || bzt_pool_ref_fp32_mul_exact(
              product_corners[index].a, product_corners[index].b
          ) != product_corners[index].product) begin
        report_error($sformatf("reference product corner %0d disagrees with its table", index));
      end
    end
  endtask

  // One-slot bags with one corner product in every lane, operands both ways
  task automatic run_product_corners(format_e format);
    pool_drain_t beat;
    corner_t     corner;
    foreach (product_corners[index]) begin
      for (int swap = 0; swap < 2; swap++) begin
        corner = product_corners[index];
        if (swap == 1) corner = '{corner.b, corner.a, corner.product};
        for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
          beat           = idle_beat();
          beat.valid     = 1'b1;
          beat.beat      = beat_t'(beat_index);
          beat.has_data  = 1'b1;
          beat.weight    = corner.a;
          beat.format    = format;
          beat.direction = DIR_FORWARD;
          beat.first     = 1'b1;
          beat.last      = 1'b1;
          beat.bag_id    = next_bag_id;
          beat.status    = ST_OKAY;
          for (int lane = 0; lane < lanes_used(format); lane++) begin
            if (format == FMT_FP32) beat.data[lane*32+:32] = corner.b;
            else beat.data[lane*16+:16] = corner.b[31:16];
          end
          plan.push_back(beat);
        end
        next_bag_id = next_bag_id + 1'b1;
        forward_bags++;
        single_bags++;
        slots++;
        // Keep a gap now and then so that hand-offs differ
        if ((index + swap) % 3 == 0) plan_idle(1);
      end
    end
    wait_empty();
  endtask

  // Bags whose sums depend on entry order, with every weight 1.0
  task automatic plan_fixed_bag(format_e format, logic [31:0] elements[], logic [31:0] weight,
                                int slot_gap);
    pool_drain_t beat;
    for (int slot = 0; slot < elements.size(); slot++) begin
      for (int beat_index = 0; beat_index < BeatsPerRow; beat_index++) begin
        beat           = idle_beat();
        beat.valid     = 1'b1;
        beat.beat      = beat_t'(beat_index);
        beat.has_data  = 1'b1;
        beat.weight    = weight;
        beat.format    = format;
        beat.direction = DIR_FORWARD;
        beat.first     = (slot == 0);
        beat.last      = (slot == elements.size() - 1);
        beat.bag_id    = next_bag_id;
        beat.status    = ST_OKAY;
        for (int lane = 0; lane < lanes_used(format); lane++) begin
          if (format == FMT_FP32) beat.data[lane*32+:32] = elements[slot];
          else beat.data[lane*16+:16] = elements[slot][31:16];
        end
        plan.push_back(beat);
      end
      slots++;
      plan_idle(slot_gap);
    end
    next_bag_id = next_bag_id + 1'b1;
    forward_bags++;
  endtask

  // Sums worked by hand, checked on the result of the last bag planned
  task automatic check_hand_sum(logic [31:0] want, string name);
    wait_empty();
    if (model_acc[0][0] !== want) begin
      report_error($sformatf(
                   "reference sum '%s' gave %h, worked by hand %h", name, model_acc[0][0], want));
    end
  endtask

  task automatic run_order_cases();
    // 2^24 then two halves of an ulp: each add ties and stays even
    plan_fixed_bag(FMT_FP32, '{32'h4B800000, 32'h3F800000, 32'h3F800000}, 32'h3F800000, 0);
    check_hand_sum(32'h4B800000, "2^24 + 1 + 1");
    // The same terms in the other order carry
    plan_fixed_bag(FMT_FP32, '{32'h3F800000, 32'h3F800000, 32'h4B800000}, 32'h3F800000, 1);
    check_hand_sum(32'h4B800001, "1 + 1 + 2^24");
    // Tie rounding up to even
    plan_fixed_bag(FMT_FP32, '{32'h3F800001, 32'h33800000}, 32'h3F800000, 2);
    check_hand_sum(32'h3F800002, "(1 + ulp) + ulp/2");
    // Cancellation gives +0.0, and -0.0 terms leave it
    plan_fixed_bag(FMT_FP32, '{32'h3F800000, 32'hBF800000, 32'h80000000}, 32'h3F800000, 0);
    check_hand_sum(32'h00000000, "1 - 1 - 0");
    // All products -0.0 give +0.0, the start value
    plan_fixed_bag(FMT_FP32, '{32'h80000000, 32'h80000000}, 32'h3F800000, 0);
    check_hand_sum(32'h00000000, "-0 + -0 from +0");
    plan_fixed_bag(FMT_BF16, '{32'h00000000}, 32'hBF800000, 3);
    check_hand_sum(32'h00000000, "-1 x +0 in BF16");
    // Infinities of both signs give NaN, and NaN stays
    plan_fixed_bag(FMT_FP32, '{32'h7F800000, 32'hFF800000, 32'h3F800000}, 32'h3F800000, 0);
    check_hand_sum(32'h7FC00000, "inf - inf");
    plan_fixed_bag(FMT_BF16, '{32'h7F7F0000, 32'h7F7F0000}, 32'h3F800000, 0);
    check_hand_sum(32'h7F800000, "overflow of a BF16 sum in FP32");
    // Cancellation into the subnormal range
    plan_fixed_bag(FMT_FP32, '{32'h00800001, 32'h80800000}, 32'h3F800000, 0);
    check_hand_sum(32'h00000001, "subnormal difference");
    plan_fixed_bag(FMT_BF16, '{32'h00010000, 32'h00010000}, 32'h3F000000, 1);
    check_hand_sum(32'h00010000, "BF16 subnormal halves");
  endtask

  // Every slot gap inside bags and every gap between bags, lengths 1 to 4
  task automatic run_gap_sweep();
    for (int slot_gap = 0; slot_gap <= MaxGapSweep; slot_gap++) begin
      for (int bag_gap = 0; bag_gap <= MaxBagGapSweep; bag_gap++) begin
        for (int length = 1; length <= 4; length++) begin
          plan_bag(length, format_e'((slot_gap + length) % 2), DIR_FORWARD, slot_gap, 10,
                   PROFILE_PLAIN);
          gap_count[bag_gap]++;
          plan_idle(bag_gap);
          // A backward bag between forward bags at the same spacing
          if (length == 2) begin
            plan_bag(length, format_e'(bag_gap % 2), DIR_BACKWARD, slot_gap, 0, PROFILE_PLAIN);
            plan_idle(bag_gap);
          end
        end
        while (plan.size() > 0) step();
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
    if (result.valid !== 1'b0) report_error("result valid in reset");
    expected.delete();
    plan.delete();
    drain = idle_beat();
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      cycle++;
      if (result.valid !== 1'b0) report_error("result valid in reset");
      drain = idle_beat();
      drain.valid = 1'($urandom);
    end
    rst_n = 1'b1;
    resets++;
  endtask

  // Start a bag in the first cycle after reset
  task automatic first_cycle_bag();
    plan_bag($urandom_range(1, 3), format_e'($urandom_range(1)), DIR_FORWARD, 0, 0, PROFILE_PLAIN);
    first_cycle_slots++;
    wait_empty();
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  initial begin
    int mismatches;
    drain = idle_beat();
    foreach (gap_count[index]) gap_count[index] = 0;
    foreach (previous_element[index]) previous_element[index] = 32'h3F800000;

    // Check the reference itself first
    if (bzt_pool_ref_env_check() != 0) begin
      $fatal(1, "tb_pool_mac: host FP32 multiply is not IEEE RNE with subnormals");
    end
    mismatches = bzt_pool_ref_cross_check($urandom(), CrossChecks);
    $display("tb_pool_mac: reference cross-check of %0d operand pairs, %0d mismatches",
             CrossChecks, mismatches);
    if (mismatches != 0) report_error("reference paths disagree");
    check_corner_table();

    // Reset with junk on the drain link
    for (int count = 0; count < 3; count++) begin
      @(negedge clk);
      cycle++;
      drain = idle_beat();
      drain.valid = 1'($urandom);
      if (result.valid !== 1'b0) report_error("result valid in reset");
    end
    rst_n  = 1'b1;
    resets = 0;
    first_cycle_bag();

    $display("tb_pool_mac: %0d product corners in every lane, both formats",
             product_corners.size());
    run_product_corners(FMT_FP32);
    run_product_corners(FMT_BF16);

    $display("tb_pool_mac: sums that depend on order, signed zeros, NaN and subnormals");
    run_order_cases();

    $display("tb_pool_mac: slot gaps 0 to %0d in bags, gaps 0 to %0d between bags", MaxGapSweep,
             MaxBagGapSweep);
    run_gap_sweep();

    $display("tb_pool_mac: bags with no data, backward bags, long bags");
    plan_bag(5, FMT_FP32, DIR_FORWARD, 0, 100, PROFILE_CORNERS);
    plan_bag(1, FMT_BF16, DIR_FORWARD, 0, 100, PROFILE_CORNERS);
    plan_bag(3, FMT_BF16, DIR_BACKWARD, 0, 0, PROFILE_CORNERS);
    plan_bag(1, FMT_FP32, DIR_BACKWARD, 0, 0, PROFILE_CORNERS);
    plan_bag(LongBagSlots, FMT_FP32, DIR_FORWARD, 0, 5, PROFILE_PLAIN);
    plan_bag(LongBagSlots, FMT_BF16, DIR_FORWARD, -1, 5, PROFILE_CANCEL);
    plan_bag(LongBagSlots + 37, FMT_FP32, DIR_BACKWARD, 0, 0, PROFILE_PLAIN);
    plan_bag(1, FMT_FP32, DIR_FORWARD, 0, 0, PROFILE_PLAIN);
    wait_empty();

    // Random bags with two resets in the middle of them
    $display("tb_pool_mac: %0d random slots", RandomSlots);
    while (slots < RandomSlots) begin
      if (plan.size() < 8) plan_random_bag();
      step();
      if (slots >= next_report) begin
        next_report += 4000;
        $display("tb_pool_mac: %0d slots, %0d forward and %0d backward bags, %0d lane checks",
                 slots, forward_bags, backward_bags, lane_checks);
      end
      if (resets < 2 && slots > (resets + 1) * (RandomSlots / 3)) begin
        reset_mid_traffic($urandom_range(1, 4));
        first_cycle_bag();
      end
    end
    wait_empty();

    $display(
        "tb_pool_mac: %0d slots (%0d without data), %0d forward bags (%0d with no data), %0d backward bags",
        slots, empty_slots, forward_bags, all_empty_bags, backward_bags);
    $display("tb_pool_mac: %0d one-slot bags, %0d bags of %0d slots or more, %0d resets",
             single_bags, long_bags, LongBagSlots, resets);
    $display("tb_pool_mac: slot gaps 0 to 9: %p", gap_count);
    $display("tb_pool_mac: %0d products (%0d NaN, %0d infinite, %0d zero, %0d subnormal)",
             products, nan_products, inf_products, zero_products, subnormal_products);
    $display("tb_pool_mac: sums %0d NaN, %0d subnormal, %0d cancelled to +0.0", nan_sums,
             subnormal_sums, cancel_zero_sums);
    $display("tb_pool_mac: %0d results, %0d lane checks", results_seen, lane_checks);

    if (nan_products < 100 || inf_products < 100 || subnormal_products < 100 ||
        zero_products < 100 || subnormal_sums < 100 || cancel_zero_sums < 100 ||
        long_bags < 3 || single_bags < 500 || resets < 2 || first_cycle_slots < 3) begin
      report_error("too little traffic of some kind");
    end
    if (errors == 0) $display("tb_pool_mac: PASS");
    else $fatal(1, "tb_pool_mac: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
