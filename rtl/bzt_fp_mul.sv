// FP32 multiply lane

module bzt_fp_mul
  import bzt_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output logic  valid_o,
    output fp32_t product_o
);

  `include "bzt_assert.svh"

  localparam int unsigned ExpW = Fp32ExpW;
  localparam int unsigned ManW = Fp32ManW;
  localparam int unsigned SigW = ManW + 1;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned HalfW = SigW / 2;
  localparam int unsigned PartW = 2 * HalfW;
  localparam int unsigned LzW = $clog2(SigW + 1);
  localparam int unsigned BiasedW = ExpW + 2;
  localparam int unsigned FieldW = SigW + 2;
  localparam int unsigned ShiftW = $clog2(FieldW + 1);
  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic signed [BiasedW-1:0] Bias = BiasedW'(127);
  localparam logic signed [BiasedW-1:0] ExpMax = BiasedW'(255);
  localparam logic [ShiftW-1:0] MaxShift = ShiftW'(FieldW);

  typedef logic signed [BiasedW-1:0] exp_t;

  // Count leading zeros of a significand
  function automatic logic [LzW-1:0] leading_zeros(logic [SigW-1:0] sig);
    leading_zeros = LzW'(SigW);
    for (int bit_index = 0; bit_index < SigW; bit_index++) begin
      if (sig[bit_index]) leading_zeros = LzW'(SigW - 1 - bit_index);
    end
  endfunction

  // Right shift for a result below the normal range, capped where every bit
  // has moved into the sticky bit
  function automatic logic [ShiftW-1:0] subnormal_shift(exp_t exponent);
    exp_t distance;
    distance = exp_t'(1) - exponent;
    if (exponent >= exp_t'(1)) begin
      subnormal_shift = '0;
    end else if (distance >= exp_t'(FieldW)) begin
      subnormal_shift = MaxShift;
    end else begin
      subnormal_shift = ShiftW'(distance);
    end
  endfunction

  // Stage 1: classify, normalise subnormal operands, add exponents
  logic a_sign, b_sign;
  logic [ExpW-1:0] a_exp, b_exp;
  logic [ManW-1:0] a_man, b_man;
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [SigW-1:0] a_sig, b_sig;
  logic [LzW-1:0] a_lz, b_lz;
  exp_t a_exp_eff, b_exp_eff;

  logic s1_valid_q;
  logic s1_sign_q;
  logic s1_nan_d, s1_nan_q;
  logic s1_inf_d, s1_inf_q;
  logic s1_zero_d, s1_zero_q;
  logic [SigW-1:0] s1_a_sig_q, s1_b_sig_q;
  exp_t s1_exp_d, s1_exp_q;

  assign a_sign = a_i[Fp32W-1];
  assign b_sign = b_i[Fp32W-1];
  assign a_exp = a_i[Fp32W-2-:ExpW];
  assign b_exp = b_i[Fp32W-2-:ExpW];
  assign a_man = a_i[ManW-1:0];
  assign b_man = b_i[ManW-1:0];

  assign a_zero = (a_exp == '0) && (a_man == '0);
  assign b_zero = (b_exp == '0) && (b_man == '0);
  assign a_inf = (a_exp == ExpOnes) && (a_man == '0);
  assign b_inf = (b_exp == ExpOnes) && (b_man == '0);
  assign a_nan = (a_exp == ExpOnes) && (a_man != '0);
  assign b_nan = (b_exp == ExpOnes) && (b_man != '0);

  assign s1_nan_d = a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
  assign s1_inf_d = (a_inf || b_inf) && !s1_nan_d;
  assign s1_zero_d = (a_zero || b_zero) && !s1_nan_d;

  // Take subnormals at the minimum exponent, then shift the hidden bit up
  assign a_sig = {a_exp != '0, a_man};
  assign b_sig = {b_exp != '0, b_man};
  assign a_lz = leading_zeros(a_sig);
  assign b_lz = leading_zeros(b_sig);
  assign a_exp_eff = (a_exp == '0) ? exp_t'(1) : exp_t'({2'b00, a_exp});
  assign b_exp_eff = (b_exp == '0) ? exp_t'(1) : exp_t'({2'b00, b_exp});

  // Biased exponent of a product below 2.0
  assign s1_exp_d = a_exp_eff + b_exp_eff - exp_t'({1'b0, a_lz}) - exp_t'({1'b0, b_lz}) - Bias;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_sign_q  <= a_sign ^ b_sign;
      s1_nan_q   <= s1_nan_d;
      s1_inf_q   <= s1_inf_d;
      s1_zero_q  <= s1_zero_d;
      s1_a_sig_q <= a_sig << a_lz;
      s1_b_sig_q <= b_sig << b_lz;
      s1_exp_q   <= s1_exp_d;
    end
  end

  // Stage 2: four products of significand halves, exponent cases for both
  // product ranges. Halves keep the multiply short, because in mac one weight
  // register drives every lane.
  logic s2_valid_q;
  logic s2_sign_q;
  logic s2_nan_q;
  logic s2_inf_q;
  logic s2_zero_q;
  logic [PartW-1:0] s2_low_q, s2_cross_a_q, s2_cross_b_q, s2_high_q;
  logic [1:0] s2_overflow_d, s2_overflow_q;
  logic [1:0][ExpW-1:0] s2_field_d, s2_field_q;
  logic [1:0][ShiftW-1:0] s2_shift_d, s2_shift_q;
  exp_t exp_carry;

  // Index 1 holds the case of a product of 2.0 or more
  assign exp_carry = s1_exp_q + exp_t'(1);
  assign s2_overflow_d = {exp_carry >= ExpMax, s1_exp_q >= ExpMax};
  assign s2_field_d[0] = (s1_exp_q >= exp_t'(1)) ? s1_exp_q[ExpW-1:0] : '0;
  assign s2_field_d[1] = (exp_carry >= exp_t'(1)) ? exp_carry[ExpW-1:0] : '0;
  assign s2_shift_d[0] = subnormal_shift(s1_exp_q);
  assign s2_shift_d[1] = subnormal_shift(exp_carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_sign_q     <= s1_sign_q;
      s2_nan_q      <= s1_nan_q;
      s2_inf_q      <= s1_inf_q;
      s2_zero_q     <= s1_zero_q;
      s2_low_q      <= s1_a_sig_q[HalfW-1:0] * s1_b_sig_q[HalfW-1:0];
      s2_cross_a_q  <= s1_a_sig_q[SigW-1:HalfW] * s1_b_sig_q[HalfW-1:0];
      s2_cross_b_q  <= s1_a_sig_q[HalfW-1:0] * s1_b_sig_q[SigW-1:HalfW];
      s2_high_q     <= s1_a_sig_q[SigW-1:HalfW] * s1_b_sig_q[SigW-1:HalfW];
      s2_overflow_q <= s2_overflow_d;
      s2_field_q    <= s2_field_d;
      s2_shift_q    <= s2_shift_d;
    end
  end

  // Stage 3: sum the four products, normalise to a product below 2.0
  logic [ProdW-1:0] product;
  logic carry;
  logic [ProdW-1:0] norm;

  logic s3_valid_q;
  logic s3_sign_q;
  logic s3_nan_q;
  logic s3_inf_q;
  logic s3_zero_q;
  logic [FieldW-1:0] s3_field_q;
  logic s3_overflow_q;
  logic [ExpW-1:0] s3_exp_q;
  logic [ShiftW-1:0] s3_shift_q;

  assign product = {s2_high_q, s2_low_q} + (ProdW'(s2_cross_a_q) << HalfW) +
                   (ProdW'(s2_cross_b_q) << HalfW);
  assign carry = product[ProdW-1];
  assign norm = carry ? product : (product << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  // Keep hidden, fraction and round bits, and fold the rest into a sticky bit
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_sign_q     <= s2_sign_q;
      s3_nan_q      <= s2_nan_q;
      s3_inf_q      <= s2_inf_q;
      s3_zero_q     <= s2_zero_q;
      s3_field_q    <= {norm[ProdW-1-:SigW+1], norm[ProdW-SigW-2:0] != '0};
      s3_overflow_q <= s2_overflow_q[carry];
      s3_exp_q      <= s2_field_q[carry];
      s3_shift_q    <= s2_shift_q[carry];
    end
  end

  // Stage 4: denormalise below the normal range, round, pack
  logic  [FieldW-2:0] shifted;
  logic  [FieldW-1:0] lost_mask;
  logic               lsb;
  logic               round_bit;
  logic               sticky;
  logic  [ Fp32W-2:0] packed_mag;
  logic  [ Fp32W-2:0] rounded;
  fp32_t              product_d;

  logic               valid_q;
  fp32_t              product_q;

  assign shifted = (FieldW - 1)'(s3_field_q >> s3_shift_q);
  assign lost_mask = ~({FieldW{1'b1}} << s3_shift_q);

  assign lsb = shifted[2];
  assign round_bit = shifted[1];
  assign sticky = shifted[0] || ((s3_field_q & lost_mask) != '0);
  assign packed_mag = {s3_exp_q, shifted[FieldW-2:2]};

  // A carry out of the fraction moves a subnormal up to the smallest normal
  // and the largest finite value up to infinity, both correctly
  assign rounded = packed_mag + (Fp32W - 1)'(round_bit && (sticky || lsb));

  // Give -0.0 between products, which adds nothing to any sum. Mac relies on
  // it for beats without data, so that no wide select sits before its adders.
  always_comb begin
    if (!s3_valid_q) begin
      product_d = Fp32NegZero;
    end else if (s3_nan_q) begin
      product_d = Fp32QuietNan;
    end else if (s3_inf_q) begin
      product_d = {s3_sign_q, ExpOnes, {ManW{1'b0}}};
    end else if (s3_zero_q) begin
      product_d = {s3_sign_q, {(Fp32W - 1) {1'b0}}};
    end else if (s3_overflow_q) begin
      product_d = {s3_sign_q, ExpOnes, {ManW{1'b0}}};
    end else begin
      product_d = {s3_sign_q, rounded};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
  end

  assign valid_o   = valid_q;
  assign product_o = product_q;

  `BZT_ASSERT_KNOWN(ValidKnown, valid_i)
  `BZT_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_i, b_i}))
  `BZT_ASSERT(ProductKnown, valid_o |-> !$isunknown(product_o))
  `BZT_ASSERT(NegZeroBetween, !valid_o && $past(rst_ni) |-> product_o == Fp32NegZero)
  `BZT_ASSERT(Latency, valid_i |-> ##MulLatency valid_o)
  `BZT_ASSERT(NoProductWithoutOperands, !valid_i |-> ##MulLatency !valid_o)
  `BZT_ASSERT(ProductNormalised,
              s3_valid_q && !s3_zero_q && !s3_nan_q && !s3_inf_q |-> s3_field_q[FieldW-1])
  `BZT_ASSERT_INIT(LatencyMatches, MulLatency == 4)

endmodule
