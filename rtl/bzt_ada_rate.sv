// Adagrad rate: lr / (sqrt(m) + eps)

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
  localparam int unsigned PairSteps = PendingW / 2;

  // Quotient bits: one for a quotient of 1.0 or more, the significand and a
  // round bit
  localparam int unsigned QuotientSteps = SigW + 2;
  localparam int unsigned DividendW = SigW + 1;
  localparam int unsigned QuotExpW = ExpW + 2;
  localparam int unsigned FieldW = SigW + 2;
  localparam int unsigned ShiftW = $clog2(FieldW + 1);
  localparam logic [ShiftW-1:0] MaxShift = ShiftW'(FieldW);

  // Stages: unpack, root steps, round; two adder stages and the sum
  // register; unpack, quotient steps, normalise, round
  localparam int unsigned SqrtLatency = RootSteps + 2;
  localparam int unsigned AddLatency = 3;
  localparam int unsigned DivLatency = QuotientSteps + 3;
  localparam int unsigned SumStage = SqrtLatency + AddLatency;
  localparam int unsigned Latency = SqrtLatency + AddLatency + DivLatency;

  typedef logic signed [QuotExpW-1:0] quot_exp_t;

  typedef struct packed {
    logic            nan;
    logic            infinity;
    logic            zero;
    logic            sign;
    logic [ExpW-1:0] exponent;
  } root_info_t;

  // Exponent of a quotient below 1.0, biased, before any subnormal shift
  typedef struct packed {
    logic      nan;
    logic      infinity;
    logic      zero;
    logic      sign;
    quot_exp_t exponent;
  } quot_info_t;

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

  // Take one root bit a step. Step 0 takes the leading one from the first
  // radicand pair, which is never zero for a normalised significand.
  for (genvar step = 0; step <= RootSteps; step++) begin : g_root
    localparam int unsigned RemW = step + 2;
    localparam int unsigned StepPendingW = (step < PairSteps) ? PendingW - 2 * step : 0;

    logic       [RemW-1:0] rem_q;
    logic       [  step:0] root;
    root_info_t            info_q;

    if (step == 0) begin : g_first
      assign root = 1'b1;

      always_ff @(posedge clk_i) begin
        if (stage_valid[0]) begin
          rem_q  <= radicand[RadicandW-1-:2] - 2'd1;
          info_q <= root_info_d;
        end
      end
    end else begin : g_step
      logic [     1:0] pair;
      logic [  RemW:0] rem_shifted;
      logic [  RemW:0] trial;
      logic [RemW+1:0] difference;
      logic            take;
      logic [step-1:0] fraction_q;

      if (step <= PairSteps) begin : g_pair
        localparam int unsigned PrevPendingW = PendingW - 2 * (step - 1);
        assign pair = g_root[step-1].g_pending.pending_q[PrevPendingW-1-:2];
      end else begin : g_zero_pair
        assign pair = 2'b00;
      end

      // Subtract 4 x root + 1 where the remainder covers it
      assign rem_shifted = {g_root[step-1].rem_q, pair};
      assign trial = {1'b0, g_root[step-1].root, 2'b01};
      assign difference = {1'b0, rem_shifted} - {1'b0, trial};
      assign take = !difference[RemW+1];
      assign root = {1'b1, fraction_q};

      always_ff @(posedge clk_i) begin
        if (stage_valid[step]) begin
          rem_q      <= take ? difference[RemW-1:0] : rem_shifted[RemW-1:0];
          fraction_q <= step'({g_root[step-1].root, take});
          info_q     <= g_root[step-1].info_q;
        end
      end
    end

    // Radicand pairs not yet brought down
    if (StepPendingW > 0) begin : g_pending
      logic [StepPendingW-1:0] pending_q;

      if (step == 0) begin : g_load
        always_ff @(posedge clk_i) begin
          if (stage_valid[0]) pending_q <= radicand[PendingW-1:0];
        end
      end else begin : g_shift
        always_ff @(posedge clk_i) begin
          if (stage_valid[step]) pending_q <= g_root[step-1].g_pending.pending_q[StepPendingW-1:0];
        end
      end
    end
  end

  // Round the root. A root never lies halfway between two floats, and never
  // rounds up to the next binade, so the carry needs no special case.
  localparam int unsigned RootW = RootSteps + 1;

  logic       [    RootW-1:0] root_last;
  logic       [RootSteps+1:0] rem_last;
  root_info_t                 root_info;
  logic                       root_sticky;
  logic       [    Fp32W-2:0] root_rounded;
  fp32_t                      root_d;
  fp32_t                      root_q;

  assign root_last = g_root[RootSteps].root;
  assign rem_last = g_root[RootSteps].rem_q;
  assign root_info = g_root[RootSteps].info_q;
  assign root_sticky = rem_last != '0;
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

  bzt_gradacc_add #(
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
  quot_exp_t a_exp_eff, b_exp_eff;
  quot_info_t quot_info_d;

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
  assign a_exp_eff = (a_exp == '0) ? quot_exp_t'(1) : quot_exp_t'({2'b00, a_exp});
  assign b_exp_eff = (b_exp == '0) ? quot_exp_t'(1) : quot_exp_t'({2'b00, b_exp});

  // Resolve the IEEE 754 special cases. The exponent assumes a significand
  // quotient below 1.0, and normalisation adds one where it is not.
  always_comb begin
    quot_info_d.nan = a_nan || b_nan || (a_zero && b_zero) || (a_inf && b_inf);
    quot_info_d.infinity = !quot_info_d.nan && (a_inf || b_zero);
    quot_info_d.zero = !quot_info_d.nan && (a_zero || b_inf);
    quot_info_d.sign = a_sign ^ b_sign;
    quot_info_d.exponent = a_exp_eff - quot_exp_t'({1'b0, a_lz}) - b_exp_eff +
                           quot_exp_t'({1'b0, b_lz}) + quot_exp_t'(126);
  end

  // Take one quotient bit a step by restoring division. The divisor's
  // leading one is not stored.
  for (genvar step = 0; step <= QuotientSteps; step++) begin : g_quot
    localparam int unsigned QuotW = (step == 0) ? 1 : step;

    logic       [DividendW-1:0] dividend;
    logic       [    QuotW-1:0] quotient;
    logic       [     ManW-1:0] divisor_q;
    quot_info_t                 info_q;

    if (step == 0) begin : g_first
      logic [SigW-1:0] dividend_q;

      assign dividend = {1'b0, dividend_q};
      assign quotient = 1'b0;

      always_ff @(posedge clk_i) begin
        if (stage_valid[SumStage]) begin
          dividend_q <= a_norm;
          divisor_q  <= b_fraction;
          info_q     <= quot_info_d;
        end
      end
    end else begin : g_step
      logic [DividendW:0] difference;
      logic               take;
      logic [   SigW-1:0] rem_q;

      // Subtract the divisor where the partial remainder covers it
      assign difference = {1'b0, g_quot[step-1].dividend} - {2'b01, g_quot[step-1].divisor_q};
      assign take = !difference[DividendW];
      assign dividend = {rem_q, 1'b0};

      always_ff @(posedge clk_i) begin
        if (stage_valid[SumStage+step]) begin
          rem_q     <= take ? difference[SigW-1:0] : g_quot[step-1].dividend[SigW-1:0];
          quotient  <= QuotW'({g_quot[step-1].quotient, take});
          divisor_q <= g_quot[step-1].divisor_q;
          info_q    <= g_quot[step-1].info_q;
        end
      end
    end
  end

  // Normalise the quotient and find the shift of a subnormal result
  localparam int unsigned NormStage = SumStage + QuotientSteps + 2;

  logic       [QuotientSteps-1:0] quot_last;
  logic       [    DividendW-1:0] rem_final;
  quot_info_t                     quot_info;
  logic                           quot_carry;
  quot_exp_t                      quot_exp;
  quot_exp_t                      quot_distance;

  logic       [       FieldW-1:0] norm_field_q;
  logic       [         ExpW-1:0] norm_exp_q;
  logic       [       ShiftW-1:0] norm_shift_q;
  logic                           norm_overflow_q;
  logic                           norm_nan_q;
  logic                           norm_inf_q;
  logic                           norm_zero_q;
  logic                           norm_sign_q;

  assign quot_last = g_quot[QuotientSteps].quotient;
  assign rem_final = g_quot[QuotientSteps].dividend;
  assign quot_info = g_quot[QuotientSteps].info_q;
  assign quot_carry = quot_last[QuotientSteps-1];
  assign quot_exp = quot_info.exponent + quot_exp_t'(quot_carry);
  assign quot_distance = quot_exp_t'(1) - quot_exp;

  always_ff @(posedge clk_i) begin
    if (stage_valid[NormStage-1]) begin
      if (quot_carry) begin
        norm_field_q <= {quot_last[QuotientSteps-1:1], quot_last[0] || (rem_final != '0)};
      end else begin
        norm_field_q <= {quot_last[QuotientSteps-2:0], rem_final != '0};
      end
      norm_exp_q <= (quot_exp >= quot_exp_t'(1)) ? quot_exp[ExpW-1:0] : '0;
      if (quot_exp >= quot_exp_t'(1)) begin
        norm_shift_q <= '0;
      end else if (quot_distance >= quot_exp_t'(FieldW)) begin
        norm_shift_q <= MaxShift;
      end else begin
        norm_shift_q <= ShiftW'(quot_distance);
      end
      norm_overflow_q <= quot_exp >= quot_exp_t'({1'b0, ExpOnes});
      norm_nan_q <= quot_info.nan;
      norm_inf_q <= quot_info.infinity;
      norm_zero_q <= quot_info.zero;
      norm_sign_q <= quot_info.sign;
    end
  end

  // Shift a subnormal result, round to nearest even, pack
  logic  [FieldW-2:0] shifted;
  logic  [FieldW-1:0] lost_mask;
  logic               quot_sticky;
  logic  [ Fp32W-2:0] quot_rounded;
  fp32_t              k_d;
  fp32_t              k_q;

  assign shifted = (FieldW - 1)'(norm_field_q >> norm_shift_q);
  assign lost_mask = ~({FieldW{1'b1}} << norm_shift_q);
  assign quot_sticky = shifted[0] || ((norm_field_q & lost_mask) != '0);

  // A carry out of the fraction moves a subnormal up to the smallest normal
  // and the largest finite value up to infinity, both correctly
  assign quot_rounded = {norm_exp_q, shifted[FieldW-2:2]} +
                        (Fp32W - 1)'(shifted[1] && (quot_sticky || shifted[2]));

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
      k_d = {norm_sign_q, quot_rounded};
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
  logic            quot_finite;
  logic [SigW-1:0] divisor_last;

  assign root_finite  = !root_info.nan && !root_info.infinity && !root_info.zero;
  assign quot_finite  = !quot_info.nan && !quot_info.infinity && !quot_info.zero;
  assign divisor_last = {1'b1, g_quot[QuotientSteps].divisor_q};

  `BZT_ASSERT_KNOWN(ValidKnown, valid_i)
  `BZT_ASSERT(OperandsKnown, valid_i |-> !$isunknown({m_i, lr_i, eps_i}))
  `BZT_ASSERT(ResultKnown, valid_o |-> !$isunknown(k_o))
  `BZT_ASSERT(FixedLatency, valid_i |-> ##Latency valid_o)
  `BZT_ASSERT(NoResultWithoutOperands, !valid_i |-> ##Latency !valid_o)

  // The last remainder lies below 2 x root + 1 and below the divisor, here
  // doubled
  `BZT_ASSERT(
      RootRemainderBound,
      stage_valid[SqrtLatency-1] && root_finite |-> {1'b0, rem_last} <= {1'b0, root_last, 1'b0})
  `BZT_ASSERT(QuotientRemainderBound,
              stage_valid[NormStage-1] && quot_finite |-> rem_final < {divisor_last, 1'b0})
  `BZT_ASSERT(QuotientNormalised,
              stage_valid[NormStage-1] && quot_finite |-> quot_last[QuotientSteps-1-:2] != 2'b00)

endmodule
