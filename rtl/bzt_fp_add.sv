// Pipelined floating-point adder

module bzt_fp_add
  import bzt_fp_pkg::*;
#(
    parameter int unsigned ManW = Fp32ManW,
    parameter bit NarrowRound = 1'b0,
    parameter int unsigned NarrowManW = Bf16ManW,
    localparam int unsigned ExpW = Fp32ExpW,
    localparam int unsigned FloatW = 1 + ExpW + ManW
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [       1:0] load_i,
    input  logic              narrow_i,
    input  logic [FloatW-1:0] a_i,
    input  logic [FloatW-1:0] b_i,
    output logic [FloatW-1:0] sum_o
);

  `include "bzt_assert.svh"

  localparam int unsigned MagW = ExpW + ManW;
  localparam int unsigned SigW = ManW + 1;
  localparam int unsigned AlignW = SigW + 3;
  localparam int unsigned SumW = AlignW + 1;
  localparam int unsigned WideW = 2 * SigW + 2;
  localparam int unsigned CountW = $clog2(AlignW + 1);
  localparam int unsigned TreeW = 2 ** $clog2(AlignW);
  localparam int unsigned TreeLevels = $clog2(TreeW);
  localparam int unsigned NarrowDrop = NarrowRound ? (ManW - NarrowManW) : 1;
  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic [ExpW:0] ExpLimit = {1'b0, ExpOnes};
  localparam logic [ExpW-1:0] MaxShift = ExpW'(SigW + 2);
  localparam logic [FloatW-1:0] QuietNan = {1'b0, ExpOnes, 1'b1, {(ManW - 1) {1'b0}}};

  // Stage 1: unpack, order by magnitude, align
  logic a_sign, b_sign;
  logic [ExpW-1:0] a_exp, b_exp;
  logic [ExpW-1:0] a_exp_eff, b_exp_eff;
  logic [SigW-1:0] a_sig, b_sig;
  logic a_nan, b_nan, a_inf, b_inf;
  logic swap;
  logic [ExpW-1:0] diff_ab, diff_ba, exp_diff;
  logic [ ExpW-1:0] align_shift;
  logic [ SigW-1:0] small_sig;
  logic [WideW-1:0] small_wide;

  logic s1_sign_d, s1_sign_q;
  logic s1_subtract_d, s1_subtract_q;
  logic s1_nan_d, s1_nan_q;
  logic s1_inf_d, s1_inf_q;
  logic s1_narrow_q;
  logic [ExpW-1:0] s1_exp_d, s1_exp_q;
  logic [SigW-1:0] s1_big_d, s1_big_q;
  logic [AlignW-1:0] s1_small_d, s1_small_q;

  assign a_sign = a_i[FloatW-1];
  assign b_sign = b_i[FloatW-1];
  assign a_exp = a_i[MagW-1:ManW];
  assign b_exp = b_i[MagW-1:ManW];

  // Take subnormals at the minimum exponent without the hidden bit
  assign a_exp_eff = (a_exp == '0) ? ExpW'(1) : a_exp;
  assign b_exp_eff = (b_exp == '0) ? ExpW'(1) : b_exp;
  assign a_sig = {a_exp != '0, a_i[ManW-1:0]};
  assign b_sig = {b_exp != '0, b_i[ManW-1:0]};

  assign a_nan = (a_exp == ExpOnes) && (a_i[ManW-1:0] != '0);
  assign b_nan = (b_exp == ExpOnes) && (b_i[ManW-1:0] != '0);
  assign a_inf = (a_exp == ExpOnes) && (a_i[ManW-1:0] == '0);
  assign b_inf = (b_exp == ExpOnes) && (b_i[ManW-1:0] == '0);

  // Order by magnitude, with both exponent differences formed in parallel
  assign swap = b_i[MagW-1:0] > a_i[MagW-1:0];
  assign diff_ab = a_exp_eff - b_exp_eff;
  assign diff_ba = b_exp_eff - a_exp_eff;
  assign exp_diff = swap ? diff_ba : diff_ab;
  assign small_sig = swap ? a_sig : b_sig;

  // Align the smaller operand, keeping guard and round bits and a sticky bit
  assign align_shift = (exp_diff > MaxShift) ? MaxShift : exp_diff;
  assign small_wide = {small_sig, 2'b00, {SigW{1'b0}}} >> align_shift;

  assign s1_small_d = {small_wide[WideW-1:SigW], small_wide[SigW-1:0] != '0};
  assign s1_big_d = swap ? b_sig : a_sig;
  assign s1_exp_d = swap ? b_exp_eff : a_exp_eff;
  assign s1_sign_d = swap ? b_sign : a_sign;
  assign s1_subtract_d = a_sign ^ b_sign;

  // Resolve NaN and infinity operands
  assign s1_nan_d = a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
  assign s1_inf_d = (a_inf || b_inf) && !s1_nan_d;

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      s1_sign_q     <= s1_sign_d;
      s1_subtract_q <= s1_subtract_d;
      s1_nan_q      <= s1_nan_d;
      s1_inf_q      <= s1_inf_d;
      s1_narrow_q   <= narrow_i;
      s1_exp_q      <= s1_exp_d;
      s1_big_q      <= s1_big_d;
      s1_small_q    <= s1_small_d;
    end
  end

  // Stage 2: add, count leading zeros
  logic [  SumW-1:0] big_ext;
  logic [  SumW-1:0] sum;
  logic [  ExpW-1:0] shift_limit;
  logic [ TreeW-1:0] count_in;
  logic [CountW-1:0] left_shift;

  logic s2_sign_d, s2_sign_q;
  logic              s2_nan_q;
  logic              s2_inf_q;
  logic              s2_narrow_q;
  logic [  ExpW-1:0] s2_exp_q;
  logic [  SumW-1:0] s2_sum_q;
  logic [CountW-1:0] s2_shift_q;

  assign big_ext = {1'b0, s1_big_q, 3'b000};
  assign sum = s1_subtract_q ? (big_ext - {1'b0, s1_small_q}) : (big_ext + {1'b0, s1_small_q});

  // Mark the subnormal limit so that the count stops there
  assign shift_limit = s1_exp_q - ExpW'(1);

  always_comb begin
    count_in = '0;
    count_in[TreeW-1-:AlignW] = sum[AlignW-1:0];
    if (shift_limit < ExpW'(AlignW)) begin
      count_in[TreeW-1-int'(shift_limit)] = 1'b1;
    end
  end

  // Count leading zeros by a tree of pairs
  always_comb begin
    logic [TreeLevels:0][TreeW-1:0] found;
    logic [TreeLevels:0][TreeW-1:0][TreeLevels-1:0] count;
    found = '0;
    count = '0;
    for (int leaf = 0; leaf < TreeW; leaf++) begin
      found[0][leaf] = count_in[leaf];
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int node = 0; node < (TreeW >> level); node++) begin
        found[level][node] = found[level-1][2*node+1] || found[level-1][2*node];
        if (found[level-1][2*node+1]) begin
          count[level][node] = count[level-1][2*node+1];
        end else begin
          count[level][node] = count[level-1][2*node];
          count[level][node][level-1] = 1'b1;
        end
      end
    end
    if (found[TreeLevels][0]) begin
      left_shift = CountW'(count[TreeLevels][0]);
    end else begin
      left_shift = CountW'(AlignW);
    end
  end

  // Give an exact zero the sign of two like-signed zeros, else +0
  assign s2_sign_d = (sum == '0) ? (s1_sign_q && !s1_subtract_q) : s1_sign_q;

  always_ff @(posedge clk_i) begin
    if (load_i[1]) begin
      s2_sign_q   <= s2_sign_d;
      s2_nan_q    <= s1_nan_q;
      s2_inf_q    <= s1_inf_q;
      s2_narrow_q <= s1_narrow_q;
      s2_exp_q    <= s1_exp_q;
      s2_sum_q    <= sum;
      s2_shift_q  <= left_shift;
    end
  end

  // Stage 3: normalise, round to nearest even, pack
  logic              carry;
  logic [AlignW-1:0] norm;
  logic [    ExpW:0] norm_exp;
  logic              hidden;
  logic [  ExpW-1:0] exp_field;
  logic              overflow;
  logic [  MagW-1:0] packed_mag;
  logic [  MagW-1:0] round_inc;
  logic [  MagW-1:0] rounded;
  logic lsb, round_bit, sticky;

  assign carry = s2_sum_q[SumW-1];

  always_comb begin
    if (carry) begin
      norm = {s2_sum_q[SumW-1:2], s2_sum_q[1] || s2_sum_q[0]};
      norm_exp = {1'b0, s2_exp_q} + 1'b1;
    end else begin
      norm = s2_sum_q[AlignW-1:0] << s2_shift_q;
      norm_exp = {1'b0, s2_exp_q} - (ExpW + 1)'(s2_shift_q);
    end
  end

  assign hidden = norm[AlignW-1];
  assign exp_field = hidden ? norm_exp[ExpW-1:0] : '0;
  assign overflow = norm_exp >= ExpLimit;

  // Round at the element's own precision
  always_comb begin
    packed_mag = {exp_field, norm[AlignW-2:3]};
    lsb = norm[3];
    round_bit = norm[2];
    sticky = norm[1] || norm[0];
    round_inc = MagW'(1);
    if (NarrowRound && s2_narrow_q) begin
      packed_mag[NarrowDrop-1:0] = '0;
      lsb = norm[3+NarrowDrop];
      round_bit = norm[2+NarrowDrop];
      sticky = (norm[1+NarrowDrop:0] != '0);
      round_inc = MagW'(1) << NarrowDrop;
    end
    rounded = packed_mag + ((round_bit && (sticky || lsb)) ? round_inc : '0);
  end

  always_comb begin
    if (s2_nan_q) begin
      sum_o = QuietNan;
    end else if (s2_inf_q || overflow) begin
      sum_o = {s2_sign_q, ExpOnes, {ManW{1'b0}}};
    end else begin
      sum_o = {s2_sign_q, rounded};
    end
  end

  // Check normalisation of every result above the minimum exponent
  `BZT_ASSERT(
      NormalisedOrMinimum,
      $past(load_i[1])
      && !s2_nan_q && !s2_inf_q && !carry && (norm != '0) |-> hidden || (norm_exp == (ExpW + 1)'(1)))

endmodule
