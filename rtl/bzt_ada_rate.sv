// Adagrad rate unit

module bzt_ada_rate
  import bzt_fp_pkg::*;
#(
    parameter int unsigned SideW = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  fp32_t             m_i,
    input  fp32_t             lr_i,
    input  fp32_t             eps_i,
    input  logic  [SideW-1:0] side_i,
    output logic              valid_o,
    output fp32_t             k_o,
    output logic  [SideW-1:0] side_o
);

  `include "bzt_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned ManW = 23;
  localparam int unsigned SigW = ManW + 1;
  localparam int unsigned LzW = $clog2(SigW + 1);
  localparam logic [ExpW-1:0] ExpOnes = '1;

  // Root bits below the leading one: the fraction and a round bit
  localparam int unsigned RootSteps = SigW;
  localparam int unsigned RadicandW = SigW + 2;
  localparam int unsigned PendingW = RadicandW - 2;

  // Quotient bits: one for a quotient of 1.0 or more, the significand and a
  // round bit
  localparam int unsigned QuotientSteps = SigW + 2;
  localparam int unsigned DividendW = SigW + 1;
  localparam int unsigned QuotientExpW = ExpW + 2;
  localparam int unsigned FieldW = SigW + 2;
  localparam int unsigned ShiftW = $clog2(FieldW + 1);
  localparam logic [ShiftW-1:0] MaxShift = ShiftW'(FieldW);

  // Stage counts. The square root adds an unpack and a round stage, the add
  // its output register, and the divide an unpack, a normalise and a round
  // stage.
  localparam int unsigned RootStages = RootSteps / 2;
  localparam int unsigned PairStages = PendingW / 4;
  localparam int unsigned QuotientStages = QuotientSteps / 2;
  localparam int unsigned SqrtLatency = RootStages + 2;
  localparam int unsigned AddLatency = 3;
  localparam int unsigned DivLatency = QuotientStages + 3;
  localparam int unsigned SumStage = SqrtLatency + AddLatency;
  localparam int unsigned Latency = SqrtLatency + AddLatency + DivLatency;

  typedef logic signed [QuotientExpW-1:0] quotient_exp_t;

  typedef struct packed {
    logic            nan;
    logic            infinity;
    logic            zero;
    logic            sign;
    logic [ExpW-1:0] exponent;
  } root_info_t;

  // Exponent of a quotient below 1.0, biased, before any subnormal shift
  typedef struct packed {
    logic          nan;
    logic          infinity;
    logic          zero;
    logic          sign;
    quotient_exp_t exponent;
  } quotient_info_t;

  // Count leading zeros of a significand
  function automatic logic [LzW-1:0] leading_zeros(logic [SigW-1:0] sig);
    leading_zeros = LzW'(SigW);
    for (int bit_index = 0; bit_index < SigW; bit_index++) begin
      if (sig[bit_index]) leading_zeros = LzW'(SigW - 1 - bit_index);
    end
  endfunction

  // Valid pipeline
  logic [Latency:1] valid_q;
  logic [Latency:0] stage_valid;

  assign stage_valid = {valid_q, valid_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= stage_valid[Latency-1:0];
    end
  end

  // Sideband, moved every cycle
  logic [Latency:1][SideW-1:0] side_q;

  always_ff @(posedge clk_i) begin
    side_q[1] <= side_i;
    for (int stage = 2; stage <= Latency; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  // Operands held to the stage that uses them
  fp32_t [SqrtLatency:1] eps_q;
  fp32_t [   SumStage:1] lr_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      eps_q[1] <= eps_i;
      lr_q[1]  <= lr_i;
    end
    for (int stage = 2; stage <= SqrtLatency; stage++) begin
      if (stage_valid[stage-1]) eps_q[stage] <= eps_q[stage-1];
    end
    for (int stage = 2; stage <= SumStage; stage++) begin
      if (stage_valid[stage-1]) lr_q[stage] <= lr_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Square root
  // ---------------------------------------------------------------------------

  // Classify m and normalise a subnormal
  logic            m_sign;
  logic [ExpW-1:0] m_exp;
  logic [ManW-1:0] m_man;
  logic m_zero, m_inf, m_nan;
  logic       [     SigW-1:0] m_sig;
  logic       [      LzW-1:0] m_lz;
  logic       [     SigW-1:0] m_norm;
  logic       [     ExpW-1:0] m_exp_eff;
  logic       [       ExpW:0] root_exp_twice;
  logic       [RadicandW-1:0] radicand;
  root_info_t                 root_info_d;

  assign m_sign = m_i[Fp32W-1];
  assign m_exp = m_i[Fp32W-2-:ExpW];
  assign m_man = m_i[ManW-1:0];
  assign m_zero = (m_exp == '0) && (m_man == '0);
  assign m_inf = (m_exp == ExpOnes) && (m_man == '0);
  assign m_nan = (m_exp == ExpOnes) && (m_man != '0);

  assign m_sig = {m_exp != '0, m_man};
  assign m_lz = leading_zeros(m_sig);
  assign m_norm = m_sig << m_lz;
  assign m_exp_eff = (m_exp == '0) ? ExpW'(1) : m_exp;

  // Halve the biased exponent. An odd unbiased exponent shows as an odd sum
  // here, and the radicand then takes one more bit of the significand.
  assign root_exp_twice = {1'b0, m_exp_eff} + (ExpW + 1)'(127) - (ExpW + 1)'(m_lz);
  assign radicand = root_exp_twice[0] ? {m_norm, 2'b00} : {1'b0, m_norm, 1'b0};

  // Negative numbers other than -0 have no root
  assign root_info_d = '{
          nan: m_nan || (m_sign && !m_zero),
          infinity: m_inf && !m_sign,
          zero: m_zero,
          sign: m_sign,
          exponent: root_exp_twice[ExpW:1]
      };

  // Take two root bits a stage. Stage 0 takes the leading one from the first
  // radicand pair, which is never zero for a normalised significand.
  for (genvar stage = 0; stage <= RootStages; stage++) begin : g_root
    localparam int unsigned RemainderW = 2 * stage + 2;
    localparam int unsigned StagePendingW = (stage < PairStages) ? PendingW - 4 * stage : 0;

    logic       [RemainderW-1:0] remainder_q;
    logic       [     2*stage:0] root;
    root_info_t                  info_q;

    if (stage == 0) begin : g_first
      assign root = 1'b1;

      always_ff @(posedge clk_i) begin
        if (stage_valid[0]) begin
          remainder_q <= radicand[RadicandW-1-:2] - 2'd1;
          info_q <= root_info_d;
        end
      end
    end else begin : g_step
      localparam int unsigned FirstW = RemainderW + 1;
      localparam int unsigned SecondW = RemainderW + 3;

      logic [           3:0] pairs;
      logic [RemainderW-1:0] remainder_first;
      logic [RemainderW+1:0] remainder_second;
      logic [    FirstW-1:0] first;
      logic [   SecondW-1:0] second_low;
      logic [   SecondW-1:0] second_high;
      logic take_first, take_second;
      logic [        1:0] takes;
      logic [2*stage-1:0] fraction_q;

      if (stage <= PairStages) begin : g_pairs
        localparam int unsigned PrevPendingW = PendingW - 4 * (stage - 1);
        assign pairs = g_root[stage-1].g_pending.pending_q[PrevPendingW-1-:4];
      end else begin : g_zero_pairs
        assign pairs = 4'b0000;
      end

      // Subtract 4 x root + 1 for the first bit. The second bit's trial is
      // subtracted both ways at once, 8 x root + 1 after a first bit of zero
      // and 24 x root + 9 (the first trial included) after a one, so that no
      // subtraction waits for the first bit.
      assign remainder_first = {g_root[stage-1].remainder_q, pairs[3:2]};
      assign remainder_second = {remainder_first, pairs[1:0]};
      assign first = FirstW'(remainder_first) - FirstW'({g_root[stage-1].root, 2'b01});
      assign second_low = SecondW'(remainder_second) - SecondW'({g_root[stage-1].root, 3'b001});
      assign second_high = SecondW'(remainder_second) - SecondW'({g_root[stage-1].root, 4'b0000}) -
          SecondW'({g_root[stage-1].root, 3'b000}) - SecondW'(9);
      assign take_first = !first[FirstW-1];
      assign take_second = take_first ? !second_high[SecondW-1] : !second_low[SecondW-1];
      assign takes = {take_first, take_second};
      assign root = {1'b1, fraction_q};

      always_ff @(posedge clk_i) begin
        if (stage_valid[stage]) begin
          case (takes)
            2'b11:   remainder_q <= second_high[RemainderW-1:0];
            2'b10:   remainder_q <= RemainderW'({first[FirstW-3:0], pairs[1:0]});
            2'b01:   remainder_q <= second_low[RemainderW-1:0];
            default: remainder_q <= remainder_second[RemainderW-1:0];
          endcase
          fraction_q <= (2 * stage)'({g_root[stage-1].root, take_first, take_second});
          info_q     <= g_root[stage-1].info_q;
        end
      end
    end

    // Radicand pairs not yet brought down
    if (StagePendingW > 0) begin : g_pending
      logic [StagePendingW-1:0] pending_q;

      if (stage == 0) begin : g_load
        always_ff @(posedge clk_i) begin
          if (stage_valid[0]) pending_q <= radicand[PendingW-1:0];
        end
      end else begin : g_shift
        always_ff @(posedge clk_i) begin
          if (stage_valid[stage]) begin
            pending_q <= g_root[stage-1].g_pending.pending_q[StagePendingW-1:0];
          end
        end
      end
    end
  end

  // Round the root. A root never lies halfway between two floats, and never
  // rounds up to the next binade, so the carry needs no special case.
  localparam int unsigned RootW = RootSteps + 1;

  logic       [    RootW-1:0] root_last;
  logic       [RootSteps+1:0] remainder_last;
  root_info_t                 root_info;
  logic                       root_sticky;
  logic       [    Fp32W-2:0] root_rounded;
  fp32_t                      root_d;
  fp32_t                      root_q;

  assign root_last = g_root[RootStages].root;
  assign remainder_last = g_root[RootStages].remainder_q;
  assign root_info = g_root[RootStages].info_q;
  assign root_sticky = remainder_last != '0;
  assign root_rounded = {root_info.exponent, root_last[RootW-2:1]} +
                        (Fp32W - 1)'(root_last[0] && (root_sticky || root_last[1]));

  always_comb begin
    if (root_info.nan) begin
      root_d = Fp32QuietNan;
    end else if (root_info.infinity) begin
      root_d = {1'b0, ExpOnes, {ManW{1'b0}}};
    end else if (root_info.zero) begin
      root_d = {root_info.sign, {(Fp32W - 1) {1'b0}}};
    end else begin
      root_d = {1'b0, root_rounded};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[SqrtLatency-1]) root_q <= root_d;
  end

  // ---------------------------------------------------------------------------
  // Add of eps
  // ---------------------------------------------------------------------------

  fp32_t sum;
  fp32_t sum_q;

  bzt_fp_add #(
      .ManW       (ManW),
      .NarrowRound(1'b0)
  ) u_add (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  ({stage_valid[SqrtLatency+1], stage_valid[SqrtLatency]}),
      .narrow_i(1'b0),
      .a_i     (root_q),
      .b_i     (eps_q[SqrtLatency]),
      .sum_o   (sum)
  );

  always_ff @(posedge clk_i) begin
    if (stage_valid[SumStage-1]) sum_q <= sum;
  end

  // ---------------------------------------------------------------------------
  // Divide
  // ---------------------------------------------------------------------------

  // Classify both operands and normalise subnormals
  fp32_t dividend_in;
  fp32_t divisor_in;
  logic a_sign, b_sign;
  logic [ExpW-1:0] a_exp, b_exp;
  logic [ManW-1:0] a_man, b_man;
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [SigW-1:0] a_sig, b_sig;
  logic [LzW-1:0] a_lz, b_lz;
  logic [SigW-1:0] a_norm;
  logic [ManW-1:0] b_fraction;
  quotient_exp_t a_exp_eff, b_exp_eff;
  quotient_info_t quotient_info_d;

  assign dividend_in = lr_q[SumStage];
  assign divisor_in = sum_q;

  assign a_sign = dividend_in[Fp32W-1];
  assign b_sign = divisor_in[Fp32W-1];
  assign a_exp = dividend_in[Fp32W-2-:ExpW];
  assign b_exp = divisor_in[Fp32W-2-:ExpW];
  assign a_man = dividend_in[ManW-1:0];
  assign b_man = divisor_in[ManW-1:0];

  assign a_zero = (a_exp == '0) && (a_man == '0);
  assign b_zero = (b_exp == '0) && (b_man == '0);
  assign a_inf = (a_exp == ExpOnes) && (a_man == '0);
  assign b_inf = (b_exp == ExpOnes) && (b_man == '0);
  assign a_nan = (a_exp == ExpOnes) && (a_man != '0);
  assign b_nan = (b_exp == ExpOnes) && (b_man != '0);

  assign a_sig = {a_exp != '0, a_man};
  assign b_sig = {b_exp != '0, b_man};
  assign a_lz = leading_zeros(a_sig);
  assign b_lz = leading_zeros(b_sig);
  assign a_norm = a_sig << a_lz;
  assign b_fraction = ManW'(b_sig << b_lz);
  assign a_exp_eff = (a_exp == '0) ? quotient_exp_t'(1) : quotient_exp_t'({2'b00, a_exp});
  assign b_exp_eff = (b_exp == '0) ? quotient_exp_t'(1) : quotient_exp_t'({2'b00, b_exp});

  // Resolve the IEEE 754 special cases. The exponent assumes a significand
  // quotient below 1.0, and normalisation adds one where it is not.
  always_comb begin
    quotient_info_d.nan = a_nan || b_nan || (a_zero && b_zero) || (a_inf && b_inf);
    quotient_info_d.infinity = !quotient_info_d.nan && (a_inf || b_zero);
    quotient_info_d.zero = !quotient_info_d.nan && (a_zero || b_inf);
    quotient_info_d.sign = a_sign ^ b_sign;
    quotient_info_d.exponent = a_exp_eff - quotient_exp_t'({1'b0, a_lz}) - b_exp_eff +
                           quotient_exp_t'({1'b0, b_lz}) + quotient_exp_t'(126);
  end

  // Take two quotient bits a stage by restoring division. The divisor's
  // leading one is not stored.
  for (genvar stage = 0; stage <= QuotientStages; stage++) begin : g_quotient
    localparam int unsigned QuotientW = (stage == 0) ? 1 : 2 * stage;

    logic           [DividendW-1:0] dividend;
    logic           [QuotientW-1:0] quotient;
    logic           [     ManW-1:0] divisor_q;
    quotient_info_t                 info_q;

    if (stage == 0) begin : g_first
      logic [SigW-1:0] dividend_q;

      assign dividend = {1'b0, dividend_q};
      assign quotient = 1'b0;

      always_ff @(posedge clk_i) begin
        if (stage_valid[SumStage]) begin
          dividend_q <= a_norm;
          divisor_q  <= b_fraction;
          info_q     <= quotient_info_d;
        end
      end
    end else begin : g_step
      localparam int unsigned FirstW = DividendW + 1;
      localparam int unsigned SecondW = DividendW + 2;

      logic [     SigW-1:0] divisor;
      logic [DividendW-1:0] dividend_prev;
      logic [   FirstW-1:0] first;
      logic [  SecondW-1:0] second_low;
      logic [  SecondW-1:0] second_high;
      logic take_first, take_second;
      logic [          1:0] takes;
      logic [     SigW-1:0] remainder_q;
      logic [QuotientW-1:0] quotient_q;

      // Subtract the divisor for the first bit. The second bit's trial is
      // subtracted both ways at once, the divisor after a first bit of zero
      // and three times it after a one, so that no subtraction waits for the
      // first bit.
      assign divisor = {1'b1, g_quotient[stage-1].divisor_q};
      assign dividend_prev = g_quotient[stage-1].dividend;
      assign first = FirstW'(dividend_prev) - FirstW'(divisor);
      assign second_low = SecondW'({dividend_prev, 1'b0}) - SecondW'(divisor);
      assign second_high = SecondW'({dividend_prev, 1'b0}) - SecondW'({divisor, 1'b0}) -
          SecondW'(divisor);
      assign take_first = !first[FirstW-1];
      assign take_second = take_first ? !second_high[SecondW-1] : !second_low[SecondW-1];
      assign takes = {take_first, take_second};
      assign dividend = {remainder_q, 1'b0};
      assign quotient = quotient_q;

      always_ff @(posedge clk_i) begin
        if (stage_valid[SumStage+stage]) begin
          case (takes)
            2'b11:   remainder_q <= second_high[SigW-1:0];
            2'b10:   remainder_q <= {first[SigW-2:0], 1'b0};
            2'b01:   remainder_q <= second_low[SigW-1:0];
            default: remainder_q <= {dividend_prev[SigW-2:0], 1'b0};
          endcase
          quotient_q <= QuotientW'({g_quotient[stage-1].quotient, take_first, take_second});
          divisor_q  <= g_quotient[stage-1].divisor_q;
          info_q     <= g_quotient[stage-1].info_q;
        end
      end
    end
  end

  // Normalise the quotient and find the shift of a subnormal result
  localparam int unsigned NormStage = SumStage + QuotientStages + 2;

  logic           [QuotientSteps-1:0] quotient_last;
  logic           [    DividendW-1:0] remainder_final;
  quotient_info_t                     quotient_info;
  logic                               quotient_carry;
  quotient_exp_t                      quotient_exp;
  quotient_exp_t                      quotient_distance;

  logic           [       FieldW-1:0] norm_field_q;
  logic           [         ExpW-1:0] norm_exp_q;
  logic           [       ShiftW-1:0] norm_shift_q;
  logic                               norm_overflow_q;
  logic                               norm_nan_q;
  logic                               norm_inf_q;
  logic                               norm_zero_q;
  logic                               norm_sign_q;

  assign quotient_last = g_quotient[QuotientStages].quotient;
  assign remainder_final = g_quotient[QuotientStages].dividend;
  assign quotient_info = g_quotient[QuotientStages].info_q;
  assign quotient_carry = quotient_last[QuotientSteps-1];
  assign quotient_exp = quotient_info.exponent + quotient_exp_t'(quotient_carry);
  assign quotient_distance = quotient_exp_t'(1) - quotient_exp;

  always_ff @(posedge clk_i) begin
    if (stage_valid[NormStage-1]) begin
      if (quotient_carry) begin
        norm_field_q <= {
          quotient_last[QuotientSteps-1:1], quotient_last[0] || (remainder_final != '0)
        };
      end else begin
        norm_field_q <= {quotient_last[QuotientSteps-2:0], remainder_final != '0};
      end
      norm_exp_q <= (quotient_exp >= quotient_exp_t'(1)) ? quotient_exp[ExpW-1:0] : '0;
      if (quotient_exp >= quotient_exp_t'(1)) begin
        norm_shift_q <= '0;
      end else if (quotient_distance >= quotient_exp_t'(FieldW)) begin
        norm_shift_q <= MaxShift;
      end else begin
        norm_shift_q <= ShiftW'(quotient_distance);
      end
      norm_overflow_q <= quotient_exp >= quotient_exp_t'({1'b0, ExpOnes});
      norm_nan_q <= quotient_info.nan;
      norm_inf_q <= quotient_info.infinity;
      norm_zero_q <= quotient_info.zero;
      norm_sign_q <= quotient_info.sign;
    end
  end

  // Shift a subnormal result, round to nearest even, pack
  logic  [FieldW-2:0] shifted;
  logic  [FieldW-1:0] lost_mask;
  logic               quotient_sticky;
  logic  [ Fp32W-2:0] quotient_rounded;
  fp32_t              k_d;
  fp32_t              k_q;

  assign shifted = (FieldW - 1)'(norm_field_q >> norm_shift_q);
  assign lost_mask = ~({FieldW{1'b1}} << norm_shift_q);
  assign quotient_sticky = shifted[0] || ((norm_field_q & lost_mask) != '0);

  // A carry out of the fraction moves a subnormal up to the smallest normal
  // and the largest finite value up to infinity, both correctly
  assign quotient_rounded = {norm_exp_q, shifted[FieldW-2:2]} +
                        (Fp32W - 1)'(shifted[1] && (quotient_sticky || shifted[2]));

  always_comb begin
    if (norm_nan_q) begin
      k_d = Fp32QuietNan;
    end else if (norm_inf_q) begin
      k_d = {norm_sign_q, ExpOnes, {ManW{1'b0}}};
    end else if (norm_zero_q) begin
      k_d = {norm_sign_q, {(Fp32W - 1) {1'b0}}};
    end else if (norm_overflow_q) begin
      k_d = {norm_sign_q, ExpOnes, {ManW{1'b0}}};
    end else begin
      k_d = {norm_sign_q, quotient_rounded};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[Latency-1]) k_q <= k_d;
  end

  assign valid_o = valid_q[Latency];
  assign k_o = k_q;
  assign side_o = side_q[Latency];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic            root_finite;
  logic            quotient_finite;
  logic [SigW-1:0] divisor_last;
  logic            root_in_bound;
  logic            quotient_in_bound;

  assign root_finite = !root_info.nan && !root_info.infinity && !root_info.zero;
  assign quotient_finite = !quotient_info.nan && !quotient_info.infinity && !quotient_info.zero;
  assign divisor_last = {1'b1, g_quotient[QuotientStages].divisor_q};

  // The last remainder lies below 2 x root + 1 and below the divisor, here
  // doubled
  assign root_in_bound = {1'b0, remainder_last} <= {1'b0, root_last, 1'b0};
  assign quotient_in_bound = remainder_final < {divisor_last, 1'b0};

  `BZT_ASSERT_KNOWN(ValidKnown, valid_i)
  `BZT_ASSERT(OperandsKnown, valid_i |-> !$isunknown({m_i, lr_i, eps_i}))
  `BZT_ASSERT(ResultKnown, valid_o |-> !$isunknown(k_o))
  `BZT_ASSERT(FixedLatency, valid_i |-> ##Latency valid_o)
  `BZT_ASSERT(NoResultWithoutOperands, !valid_i |-> ##Latency !valid_o)
  `BZT_ASSERT(RootRemainderBound, stage_valid[SqrtLatency-1] && root_finite |-> root_in_bound)
  `BZT_ASSERT(QuotientRemainderBound,
              stage_valid[NormStage-1] && quotient_finite |-> quotient_in_bound)
  `BZT_ASSERT(
      QuotientNormalised,
      stage_valid[NormStage-1] && quotient_finite |-> quotient_last[QuotientSteps-1-:2] != 2'b00)

endmodule
