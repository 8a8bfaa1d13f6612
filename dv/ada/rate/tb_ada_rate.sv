// Adagrad rate unit test

module tb_ada_rate;

  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;

  import "DPI-C" function int unsigned bzt_ref_ada_rate(
    input int unsigned m,
    input int unsigned lr,
    input int unsigned eps
  );
  import "DPI-C" function int unsigned bzt_ref_fp32_sqrt(input int unsigned value);
  import "DPI-C" function int unsigned bzt_ref_fp32_scale(
    input int unsigned value,
    input int shift
  );

  localparam int unsigned SideW = AdaSideW;
  localparam int unsigned RandomRoots = 100_000;
  localparam int unsigned RandomQuotients = 100_000;
  localparam int unsigned ExactCases = 4_000;
  localparam int unsigned NearTieCases = 4_000;
  localparam int unsigned MaxErrorsShown = 30;
  localparam longint WatchdogCycles = 2_000_000;

  // Operand classes, counted apart in the report
  typedef enum int {
    SET_SPECIAL,
    SET_ROOT,
    SET_QUOTIENT,
    SET_EXACT,
    SET_NEAR_TIE,
    SET_RESET,
    NUM_SETS
  } set_e;

  localparam string SetNames[NUM_SETS] = '{
      "special",
      "root",
      "quotient",
      "exact",
      "near tie",
      "reset"
  };

  typedef struct {
    fp32_t            m;
    fp32_t            lr;
    fp32_t            eps;
    fp32_t            k;
    logic [SideW-1:0] side;
    longint           cycle;
    set_e             set;
  } expect_t;

  // Operands that every special case combines: zeros, the ends of the
  // subnormal and normal ranges, one, infinities and NaNs, each of both signs
  localparam int unsigned NumSpecials = 20;
  localparam fp32_t Specials[NumSpecials] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h8000_0001,
      32'h007F_FFFF,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0000,
      32'h7F80_0001,
      32'hFF80_0001,
      32'h7FA0_0000,
      32'hFFFF_FFFF
  };

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              valid_in = 1'b0;
  fp32_t             m_in = '0;
  fp32_t             lr_in = '0;
  fp32_t             eps_in = '0;
  logic  [SideW-1:0] side_in = '0;
  logic              valid_out;
  fp32_t             k_out;
  logic  [SideW-1:0] side_out;

  bzt_ada_rate #(
      .SideW(SideW)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .m_i    (m_in),
      .lr_i   (lr_in),
      .eps_i  (eps_in),
      .side_i (side_in),
      .valid_o(valid_out),
      .k_o    (k_out),
      .side_o (side_out)
  );

  always #5 clk = ~clk;

  expect_t pending            [       $];
  longint  cycle = 0;
  int      errors = 0;
  int      value_errors       [NUM_SETS];
  int      checked            [NUM_SETS];
  int      latency_errors = 0;
  int      side_errors = 0;
  int      stray_outputs = 0;
  int      latency_seen       [int];
  int      gap_percent = 20;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_ada_rate: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void report_error(input string text);
    errors++;
    if (errors <= MaxErrorsShown) $error("tb_ada_rate: cycle %0d: %s", cycle, text);
  endfunction

  // Count cycles. A value driven or sampled at the falling edge belongs to
  // the cycle that ends at the next rising edge.
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      if (valid_out !== 1'b0) report_error($sformatf("valid_o is %b during reset", valid_out));
    end else if ($isunknown(valid_out)) begin
      report_error("valid_o is unknown");
    end else if (valid_out) begin
      if (pending.size() == 0) begin
        stray_outputs++;
        report_error($sformatf("valid_o with no input outstanding, k_o %h", k_out));
      end else begin
        expect_t item;
        int latency;
        item = pending.pop_front();
        latency = int'(cycle - item.cycle);
        checked[item.set]++;
        if (!latency_seen.exists(latency)) latency_seen[latency] = 0;
        latency_seen[latency]++;
        if (latency != RateLatency) begin
          latency_errors++;
          if (latency_errors <= 3)
            report_error(
                $sformatf(
                "output %0d cycles after its input, RateLatency is %0d", latency, RateLatency));
        end
        if (side_out !== item.side) begin
          side_errors++;
          report_error($sformatf("side_o %h, expected %h", side_out, item.side));
        end
        if (k_out !== item.k) begin
          value_errors[item.set]++;
          report_error($sformatf(
                       "%s case: m %h lr %h eps %h, expected k %h seen %h",
                       SetNames[item.set],
                       item.m,
                       item.lr,
                       item.eps,
                       item.k,
                       k_out
                       ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  // Present one input in the next cycle, after a random gap
  task automatic present(input fp32_t m, input fp32_t lr, input fp32_t eps, input set_e set);
    expect_t item;
    while ($urandom_range(99) < gap_percent) idle_cycle();
    item.m = m;
    item.lr = lr;
    item.eps = eps;
    item.k = bzt_ref_ada_rate(m, lr, eps);
    item.side = SideW'({$urandom(), $urandom()});
    item.set = set;
    m_in = m;
    lr_in = lr;
    eps_in = eps;
    side_in = item.side;
    valid_in = 1'b1;
    item.cycle = cycle;
    pending.push_back(item);
    @(negedge clk);
    valid_in = 1'b0;
  endtask

  // A cycle with valid low and junk on the operands, which must be ignored
  task automatic idle_cycle();
    valid_in = 1'b0;
    m_in = $urandom();
    lr_in = $urandom();
    eps_in = $urandom();
    side_in = SideW'({$urandom(), $urandom()});
    @(negedge clk);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (pending.size() > 0 && waited < int'(RateLatency) + 200) begin
      idle_cycle();
      waited++;
    end
    repeat (int'(RateLatency) + 8) idle_cycle();
    if (pending.size() > 0) begin
      report_error($sformatf("%0d inputs got no output", pending.size()));
      pending.delete();
    end
  endtask

  // Operand with a random exponent in [low, high], random sign at the given percentage
  function automatic fp32_t random_fp32(input int unsigned low, input int unsigned high,
                                        input int unsigned negative_percent);
    logic sign;
    logic [22:0] fraction;
    sign = $urandom_range(99) < negative_percent;
    case ($urandom_range(
        7
    ))
      0: fraction = '0;
      1: fraction = '1;
      2: fraction = 23'($urandom_range(15));
      3: fraction = ~23'($urandom_range(15));
      default: fraction = 23'($urandom());
    endcase
    return {sign, 8'($urandom_range(high, low)), fraction};
  endfunction

  // m as the state holds it: mostly moderate, at times anywhere in the
  // finite range, subnormals included
  function automatic fp32_t random_m();
    case ($urandom_range(
        9
    ))
      0: return random_fp32(0, 0, 3);
      1: return random_fp32(0, 254, 3);
      2: return random_fp32(1, 40, 3);
      3: return random_fp32(200, 254, 3);
      default: return random_fp32(90, 160, 3);
    endcase
  endfunction

  // lr, mostly the customary small values, at times far out so that the
  // quotient overflows or turns subnormal
  function automatic fp32_t random_lr();
    case ($urandom_range(
        9
    ))
      0: return random_fp32(0, 254, 5);
      1: return random_fp32(0, 30, 5);
      2: return random_fp32(220, 254, 5);
      default: return random_fp32(100, 130, 5);
    endcase
  endfunction

  // eps near sqrt(m), far below it, far above it, or zero
  function automatic fp32_t random_eps(input fp32_t m);
    int unsigned root_exponent;
    root_exponent = (int'(m[30:23]) + 127) / 2;
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return random_fp32(0, 254, 5);
      2: return random_fp32(60, 110, 5);
      3: return random_fp32(0, 20, 5);
      default:
      return random_fp32(
          root_exponent > 30 ? root_exponent - 30 : 0,
          root_exponent + 3 > 254 ? 254 : root_exponent + 3,
          5
      );
    endcase
  endfunction

  // Significand of 12 bits, so that its square and its product with another
  // such significand are exact in FP32
  function automatic fp32_t short_fp32(input int unsigned low, input int unsigned high);
    return {1'b0, 8'($urandom_range(high, low)), 11'($urandom()), 12'h000};
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic special_cases();
    $display("tb_ada_rate: every triple of %0d special values for m, lr and eps", NumSpecials);
    foreach (Specials[m_index])
      foreach (Specials[lr_index])
        foreach (Specials[eps_index])
          present(Specials[m_index], Specials[lr_index], Specials[eps_index], SET_SPECIAL);

    // Quotients that tie in the subnormal range: lr / 2 and lr / 4
    for (int unsigned ulps = 1; ulps <= 64; ulps++) begin
      present(32'h4080_0000, 32'(ulps), '0, SET_SPECIAL);
      present(32'h4080_0000, 32'h8000_0000 | 32'(ulps), '0, SET_SPECIAL);
      present(32'h4180_0000, 32'(ulps), '0, SET_SPECIAL);
    end
  endtask

  task automatic root_cases();
    $display("tb_ada_rate: %0d random m with eps zero", RandomRoots);
    for (int unsigned index = 0; index < RandomRoots; index++) begin
      fp32_t m;
      m = random_m();
      present(m, index % 2 == 0 ? random_lr() : root_probe(m), '0, SET_ROOT);
      if (index % 20_000 == 19_999) $display("tb_ada_rate: %0d roots presented", index + 1);
    end
  endtask

  task automatic quotient_cases();
    $display("tb_ada_rate: %0d random m, lr and eps", RandomQuotients);
    for (int unsigned index = 0; index < RandomQuotients; index++) begin
      fp32_t m;
      m = random_m();
      present(m, random_lr(), random_eps(m), SET_QUOTIENT);
      if (index % 20_000 == 19_999) $display("tb_ada_rate: %0d quotients presented", index + 1);
    end
  endtask

  // Exact roots and quotients: m = s^2 and lr = s x q with short
  // significands give sqrt(m) = s and k = q with no rounding, which checks the
  // remainder and sticky logic where nothing is to be rounded
  task automatic exact_cases();
    $display("tb_ada_rate: %0d exact roots and quotients", ExactCases);
    for (int unsigned index = 0; index < ExactCases; index++) begin
      fp32_t root, quotient, m, lr;
      root = short_fp32(70, 180);
      quotient = short_fp32(70, 180);
      m = square(root);
      lr = product(root, quotient);
      if (index % 2 == 1) lr[31] = 1'b1;
      present(m, lr, '0, SET_EXACT);
    end
  endtask

  // Exact square and product of short significands, by integer arithmetic
  function automatic fp32_t square(input fp32_t value);
    return product(value, value);
  endfunction

  function automatic fp32_t product(input fp32_t left, input fp32_t right);
    logic [23:0] left_significand, right_significand;
    logic [47:0] full;
    int exponent;
    left_significand = {1'b1, left[22:0]};
    right_significand = {1'b1, right[22:0]};
    full = left_significand * right_significand;
    exponent = int'(left[30:23]) + int'(right[30:23]) - 127;
    if (full[47]) return {1'b0, 8'(exponent + 1), full[46:24]};
    return {1'b0, 8'(exponent), full[45:23]};
  endfunction

  // lr = sqrt(m) x 2^j, so that k = 2^j exactly when the root is right and a
  // root one unit off shows in k
  function automatic fp32_t root_probe(input fp32_t m);
    return bzt_ref_fp32_scale(bzt_ref_fp32_sqrt(m), $urandom_range(40) - 20);
  endfunction

  // Square root of a modulo 2^25, for a = 1 mod 8, by lifting one bit a step
  function automatic longint unsigned root_mod(input longint unsigned a);
    longint unsigned x;
    x = 1;
    for (int bits = 3; bits < 25; bits++) if (((x * x - a) >> bits) & 1) x += 64'd1 << (bits - 1);
    return x & ((64'd1 << 25) - 1);
  endfunction

  // Inverse of an odd d modulo 2^24, by Newton steps
  function automatic longint unsigned inverse_mod(input longint unsigned d);
    longint unsigned x;
    x = d;
    repeat (4) x = (x * (2 - d * x)) & ((64'd1 << 24) - 1);
    return x;
  endfunction

  // Roots and quotients that lie within 2^-12 of a unit in the last place
  // from a tie, the hardest to round. A root: m x 2^25 = T^2 -/+ r with T odd
  // of 25 bits and r small, so sqrt(m) is just below or above the tie T/2^24.
  // A quotient: L x 2^24 = D x T +/- 1, so L / D is just above or below it.
  // The reference must round each away from the tie, which is checked first.
  task automatic near_tie_cases();
    int made;
    $display("tb_ada_rate: %0d roots and %0d quotients next to a tie", NearTieCases, NearTieCases);
    made = 0;
    while (made < NearTieCases) begin
      longint unsigned offset, residue, root, halfway, square, significand;
      bit above;
      fp32_t m;
      above = 1'(made);
      offset = above ? 7 + 8 * $urandom_range(1000) : 1 + 8 * $urandom_range(1000);
      residue = above ? (64'd1 << 25) - offset : offset;
      root = root_mod(residue);
      case ($urandom_range(
          3
      ))
        0: halfway = root;
        1: halfway = (64'd1 << 25) - root;
        2: halfway = (root + (64'd1 << 24)) & ((64'd1 << 25) - 1);
        default: halfway = ((64'd1 << 25) - root + (64'd1 << 24)) & ((64'd1 << 25) - 1);
      endcase
      if (halfway < (64'd1 << 24)) continue;
      square = halfway * halfway;
      significand = (above ? square + offset : square - offset) >> 25;
      if (significand < (64'd1 << 23) || significand >= (64'd1 << 24)) continue;
      m = {1'b0, 8'(127 + 2 * ($urandom_range(80) - 40)), significand[22:0]};
      if ((bzt_ref_fp32_sqrt(
              m
          ) & 32'h7F_FFFF) != (32'((halfway + (above ? 1 : -1)) >> 1) & 32'h7F_FFFF))
        report_error($sformatf("root of %h is not next to a tie", m));
      present(m, root_probe(m), '0, SET_NEAR_TIE);
      made++;
    end
    made = 0;
    while (made < NearTieCases) begin
      longint unsigned divisor, halfway, dividend;
      bit above;
      fp32_t lr, eps;
      above = 1'(made);
      divisor = longint'({1'b1, 22'($urandom()), 1'b1});
      halfway = (64'd1 << 24) + ((above ? (64'd1 << 24) - inverse_mod(divisor) :
                                  inverse_mod(divisor)) & ((64'd1 << 24) - 1));
      dividend = above ? (divisor * halfway + 1) >> 24 : (divisor * halfway - 1) >> 24;
      if (dividend < (64'd1 << 23) || dividend >= (64'd1 << 24)) continue;
      eps = {1'b0, 8'($urandom_range(150, 100)), divisor[22:0]};
      lr  = {1'b0, 8'(int'(eps[30:23]) + $urandom_range(20) - 10), dividend[22:0]};
      if ((bzt_ref_ada_rate(
              '0, lr, eps
          ) & 32'h7F_FFFF) != (32'((halfway + (above ? 1 : -1)) >> 1) & 32'h7F_FFFF))
        report_error($sformatf("quotient %h / %h is not next to a tie", lr, eps));
      present('0, lr, eps, SET_NEAR_TIE);
      made++;
    end
  endtask

  // Reset in mid-traffic: outputs of earlier inputs never appear, and an
  // input in the first cycle after reset is served
  task automatic reset_cases();
    $display("tb_ada_rate: reset with %0d inputs in flight", RateLatency / 2);
    repeat (RateLatency / 2) present(random_m(), random_lr(), '0, SET_RESET);
    #2 rst_n = 1'b0;
    #1;
    if (valid_out !== 1'b0) report_error("valid_o not low at once in reset");
    pending.delete();
    repeat (3) idle_cycle();
    rst_n = 1'b1;
    gap_percent = 0;
    present(32'h4080_0000, 32'h3F80_0000, '0, SET_RESET);
    present(random_m(), random_lr(), '0, SET_RESET);
    gap_percent = 20;
    drain();
  endtask

  initial begin
    int total, shown;
    foreach (value_errors[set]) begin
      value_errors[set] = 0;
      checked[set] = 0;
    end

    // Reset, then nothing out of an idle unit
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (int'(RateLatency) + 8) idle_cycle();
    if (checked.sum() != 0 || stray_outputs != 0) report_error("output from an idle unit");

    special_cases();
    drain();
    exact_cases();
    near_tie_cases();
    drain();
    gap_percent = 0;
    root_cases();
    gap_percent = 30;
    quotient_cases();
    drain();
    reset_cases();

    // Results
    total = 0;
    foreach (checked[set]) begin
      $display("tb_ada_rate: %s: %0d outputs checked, %0d wrong", SetNames[set], checked[set],
               value_errors[set]);
      total += checked[set];
    end
    shown = 0;
    foreach (latency_seen[latency]) begin
      if (shown < 8)
        $display(
            "tb_ada_rate: %0d outputs at a latency of %0d cycles (RateLatency %0d)",
            latency_seen[latency],
            latency,
            RateLatency
        );
      shown++;
    end
    if (shown > 8) $display("tb_ada_rate: outputs at %0d other latencies", shown - 8);
    $display("tb_ada_rate: %0d outputs in %0d cycles", total, cycle);
    $display("tb_ada_rate: %0d with a wrong side band, %0d at a wrong latency", side_errors,
             latency_errors);
    if (errors == 0) $display("tb_ada_rate: PASS");
    else $error("tb_ada_rate: %0d errors", errors);
    $finish;
  end

endmodule
