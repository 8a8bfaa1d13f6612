/* Gradient accumulator reference arithmetic */

#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

/* Keep C linkage when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define EXP_BITS 8
#define EXP_ONES 0xFFu
#define FP32_MAN_BITS 23
#define BF16_MAN_BITS 7
#define FP32_QUIET_NAN 0x7FC00000u
#define BF16_QUIET_NAN 0x7FC0u

/* Wide enough for the largest operand, 24 bits shifted by 253 */
#define BIG_WORDS 10

typedef struct {
  uint32_t word[BIG_WORDS];
} big_t;

static float float_from_bits(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t bits_from_float(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* FP32 sum by the host's single-precision addition */
unsigned int ref_fp32_add(unsigned int row, unsigned int grad) {
  volatile float left = float_from_bits(row);
  volatile float right = float_from_bits(grad);
  volatile float sum = left + right;
  if (isnan(sum)) return FP32_QUIET_NAN;
  return bits_from_float(sum);
}

/* Exact sum as a wide integer, then one rounding */
static void big_clear(big_t *value) { memset(value, 0, sizeof *value); }

static void big_set_shifted(big_t *value, uint32_t small, int shift) {
  big_clear(value);
  for (int bit = 0; bit < 32; bit++) {
    if ((small >> bit) & 1u) {
      int pos = bit + shift;
      value->word[pos / 32] |= 1u << (pos % 32);
    }
  }
}

static int big_compare(const big_t *left, const big_t *right) {
  for (int index = BIG_WORDS - 1; index >= 0; index--) {
    if (left->word[index] != right->word[index]) {
      return left->word[index] > right->word[index] ? 1 : -1;
    }
  }
  return 0;
}

static void big_add(big_t *out, const big_t *left, const big_t *right) {
  uint64_t carry = 0;
  for (int index = 0; index < BIG_WORDS; index++) {
    uint64_t total = (uint64_t)left->word[index] + right->word[index] + carry;
    out->word[index] = (uint32_t)total;
    carry = total >> 32;
  }
}

/* left - right, with left >= right */
static void big_sub(big_t *out, const big_t *left, const big_t *right) {
  uint64_t borrow = 0;
  for (int index = 0; index < BIG_WORDS; index++) {
    uint64_t minuend = (uint64_t)left->word[index];
    uint64_t subtrahend = (uint64_t)right->word[index] + borrow;
    borrow = minuend < subtrahend;
    out->word[index] = (uint32_t)(minuend - subtrahend);
  }
}

static int big_bit(const big_t *value, int pos) {
  if (pos < 0) return 0;
  return (value->word[pos / 32] >> (pos % 32)) & 1u;
}

static int big_msb(const big_t *value) {
  for (int pos = BIG_WORDS * 32 - 1; pos >= 0; pos--) {
    if (big_bit(value, pos)) return pos;
  }
  return -1;
}

static int big_any_below(const big_t *value, int pos) {
  for (int bit = 0; bit < pos; bit++) {
    if (big_bit(value, bit)) return 1;
  }
  return 0;
}

static uint32_t big_field(const big_t *value, int low, int width) {
  uint32_t field = 0;
  for (int bit = 0; bit < width; bit++) {
    field |= (uint32_t)big_bit(value, low + bit) << bit;
  }
  return field;
}

/*
 * Add two values with an 8-bit exponent and man_bits of fraction. Magnitudes
 * are integers in units of the smallest subnormal, so the sum is exact until
 * the single rounding to nearest even at the end.
 */
static uint32_t exact_add(uint32_t left, uint32_t right, int man_bits) {
  const int sign_pos = EXP_BITS + man_bits;
  const uint32_t man_mask = (1u << man_bits) - 1u;
  const uint32_t quiet_nan = (EXP_ONES << man_bits) | (1u << (man_bits - 1));
  const uint32_t infinity = EXP_ONES << man_bits;

  uint32_t sign[2], exp[2], frac[2];
  uint32_t operand[2] = {left, right};
  for (int index = 0; index < 2; index++) {
    sign[index] = (operand[index] >> sign_pos) & 1u;
    exp[index] = (operand[index] >> man_bits) & EXP_ONES;
    frac[index] = operand[index] & man_mask;
  }

  /* Specials */
  int nan_in = (exp[0] == EXP_ONES && frac[0] != 0) || (exp[1] == EXP_ONES && frac[1] != 0);
  int inf0 = exp[0] == EXP_ONES && frac[0] == 0;
  int inf1 = exp[1] == EXP_ONES && frac[1] == 0;
  if (nan_in || (inf0 && inf1 && sign[0] != sign[1])) return quiet_nan;
  if (inf0) return (sign[0] << sign_pos) | infinity;
  if (inf1) return (sign[1] << sign_pos) | infinity;

  /* Exact magnitudes */
  big_t mag[2];
  for (int index = 0; index < 2; index++) {
    uint32_t sig = exp[index] ? ((1u << man_bits) | frac[index]) : frac[index];
    int scale = exp[index] ? (int)exp[index] - 1 : 0;
    big_set_shifted(&mag[index], sig, scale);
  }

  big_t total;
  uint32_t result_sign;
  if (sign[0] == sign[1]) {
    big_add(&total, &mag[0], &mag[1]);
    result_sign = sign[0];
  } else {
    int order = big_compare(&mag[0], &mag[1]);
    if (order == 0) return 0; /* x + (-x) is +0 */
    if (order > 0) {
      big_sub(&total, &mag[0], &mag[1]);
      result_sign = sign[0];
    } else {
      big_sub(&total, &mag[1], &mag[0]);
      result_sign = sign[1];
    }
  }

  int msb = big_msb(&total);
  uint32_t magnitude;
  if (msb <= man_bits) {
    /* Below two units of the minimum normal the encoding is the value */
    magnitude = big_field(&total, 0, man_bits + 1);
  } else {
    int shift = msb - man_bits;
    uint32_t keep = big_field(&total, shift, man_bits + 1);
    int round_bit = big_bit(&total, shift - 1);
    int sticky = big_any_below(&total, shift - 1);
    if (round_bit && (sticky || (keep & 1u))) keep++;
    if (keep >> (man_bits + 1)) {
      keep >>= 1;
      shift++;
    }
    uint32_t exp_field = (uint32_t)shift + 1u;
    if (exp_field >= EXP_ONES) {
      magnitude = infinity;
    } else {
      magnitude = (exp_field << man_bits) | (keep & man_mask);
    }
  }
  return (result_sign << sign_pos) | magnitude;
}

unsigned int ref_fp32_add_exact(unsigned int row, unsigned int grad) {
  return exact_add(row, grad, FP32_MAN_BITS);
}

/* BF16 sum by the exact integer path */
unsigned int ref_bf16_add(unsigned int row, unsigned int grad) {
  return exact_add(row & 0xFFFFu, grad & 0xFFFFu, BF16_MAN_BITS);
}

/*
 * BF16 sum by host FP32 addition and a second rounding to BF16. FP32 has more
 * than twice the BF16 precision plus two bits, so the double rounding of a
 * sum is innocuous and this path must agree with the exact one.
 */
unsigned int ref_bf16_add_float(unsigned int row, unsigned int grad) {
  uint32_t sum = ref_fp32_add((row & 0xFFFFu) << 16, (grad & 0xFFFFu) << 16);
  if (sum == FP32_QUIET_NAN) return BF16_QUIET_NAN;
  if (((sum >> 23) & EXP_ONES) == EXP_ONES) return sum >> 16;
  sum += 0x7FFFu + ((sum >> 16) & 1u);
  return sum >> 16;
}

/* Check that the host adds in round-to-nearest with subnormals kept */
int ref_env_check(void) {
  int faults = 0;
  if (fegetround() != FE_TONEAREST) faults++;
  if (ref_fp32_add(0x00000001u, 0x00000001u) != 0x00000002u) faults++;
  if (ref_fp32_add(0x00800000u, 0x80000001u) != 0x007FFFFFu) faults++;
  if (ref_fp32_add(0x3F800000u, 0x33800000u) != 0x3F800000u) faults++;
  if (ref_fp32_add(0x3F800001u, 0x33800000u) != 0x3F800002u) faults++;
  return faults;
}

/* Draw operands the way the testbench does, on a generator of our own */
static uint32_t draw_state = 1u;

static uint32_t draw(void) {
  draw_state ^= draw_state << 13;
  draw_state ^= draw_state >> 17;
  draw_state ^= draw_state << 5;
  return draw_state;
}

static uint32_t draw_operand(int man_bits, uint32_t near) {
  const int width = 1 + EXP_BITS + man_bits;
  const uint32_t mask = (width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1u);
  uint32_t value = draw() & mask;
  switch (draw() % 4) {
    case 0:
      return value;
    case 1: {
      /* Near the other operand, for cancellation */
      int32_t exp = (int32_t)((near >> man_bits) & EXP_ONES) + (int32_t)(draw() % 5) - 2;
      if (exp < 0) exp = 0;
      if (exp > 254) exp = 254;
      uint32_t frac = (near ^ (draw() & ((1u << (draw() % (man_bits + 1))) - 1u))) &
                      ((1u << man_bits) - 1u);
      return ((draw() & 1u) << (width - 1)) | ((uint32_t)exp << man_bits) | frac;
    }
    case 2:
      /* Subnormal or small */
      return (value & ~(0xFEu << man_bits)) | ((draw() % 3) << man_bits);
    default:
      /* Near overflow */
      return (value & ~(EXP_ONES << man_bits)) | ((250u + draw() % 5) << man_bits);
  }
}

/* Compare the two FP32 paths and the two BF16 paths on drawn operands */
int ref_cross_check(unsigned int seed, int count) {
  int mismatches = 0;
  draw_state = seed ? seed : 1u;
  for (int index = 0; index < count; index++) {
    uint32_t left = draw_operand(FP32_MAN_BITS, 0);
    uint32_t right = draw_operand(FP32_MAN_BITS, left);
    if (ref_fp32_add(left, right) != ref_fp32_add_exact(left, right)) mismatches++;
    left = draw_operand(BF16_MAN_BITS, 0);
    right = draw_operand(BF16_MAN_BITS, left);
    if (ref_bf16_add(left, right) != ref_bf16_add_float(left, right)) mismatches++;
  }
  return mismatches;
}

#ifdef __cplusplus
}
#endif
