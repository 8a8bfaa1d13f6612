/* Pooling engine reference paths and operand classes */

#include <math.h>
#include <stdint.h>
#include <string.h>

/* Keep C linkage when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define POOL_FP32_QUIET_NAN 0x7FC00000u
#define POOL_BF16_QUIET_NAN 0x7FC0u
#define POOL_FP32_EXP_ONES 0xFFu
#define POOL_FP32_MAN_MASK 0x7FFFFFu
#define POOL_FP32_SIGN 0x80000000u

/* Flags returned by bzt_pool_ref_fp32_mul_class */
#define POOL_CLASS_TIE 1u
#define POOL_CLASS_SUBNORMAL 2u
#define POOL_CLASS_OVERFLOW 4u
#define POOL_CLASS_NAN 8u
#define POOL_CLASS_INEXACT 16u
#define POOL_CLASS_ZERO 32u
#define POOL_CLASS_UP 64u

/* Shared routine of dv/model/bzt_ref_fp.c */
unsigned int bzt_ref_fp32_mul(unsigned int left, unsigned int right);
unsigned int bzt_ref_bf16_round(unsigned int value);

static float pool_float_of(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t pool_bits_of(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int pool_is_nan(uint32_t bits) {
  return ((bits >> 23) & POOL_FP32_EXP_ONES) == POOL_FP32_EXP_ONES &&
         (bits & POOL_FP32_MAN_MASK) != 0;
}

static int pool_is_inf(uint32_t bits) {
  return ((bits >> 23) & POOL_FP32_EXP_ONES) == POOL_FP32_EXP_ONES &&
         (bits & POOL_FP32_MAN_MASK) == 0;
}

static int pool_is_zero(uint32_t bits) { return (bits & ~POOL_FP32_SIGN) == 0; }

/*
 * Multiply in double, which holds the 48-bit product of two FP32
 * significands exactly, then round once to FP32 by the cast.
 */
unsigned int bzt_pool_ref_fp32_mul_double(unsigned int left, unsigned int right) {
  volatile double exact = (double)pool_float_of(left) * (double)pool_float_of(right);
  volatile float product = (float)exact;
  if (isnan(product)) return POOL_FP32_QUIET_NAN;
  return pool_bits_of(product);
}

/*
 * Multiply with integers only: the exact 48-bit product of the significands,
 * then one rounding to nearest even at the FP32 or subnormal quantum. It does
 * not depend on the host's floating-point state.
 */
unsigned int bzt_pool_ref_fp32_mul_exact(unsigned int left, unsigned int right) {
  uint32_t sign = (left ^ right) & POOL_FP32_SIGN;
  uint32_t left_exp = (left >> 23) & POOL_FP32_EXP_ONES;
  uint32_t right_exp = (right >> 23) & POOL_FP32_EXP_ONES;
  uint64_t left_sig, right_sig, product, kept, rest, half;
  int exponent, top, quantum, drop;

  if (pool_is_nan(left) || pool_is_nan(right)) return POOL_FP32_QUIET_NAN;
  if ((pool_is_inf(left) && pool_is_zero(right)) || (pool_is_zero(left) && pool_is_inf(right)))
    return POOL_FP32_QUIET_NAN;
  if (pool_is_inf(left) || pool_is_inf(right)) return sign | 0x7F800000u;
  if (pool_is_zero(left) || pool_is_zero(right)) return sign;

  /* Value of each operand is sig x 2^(exp - 150), subnormals at exp 1 */
  left_sig = (left & POOL_FP32_MAN_MASK) | (left_exp ? 0x800000u : 0u);
  right_sig = (right & POOL_FP32_MAN_MASK) | (right_exp ? 0x800000u : 0u);
  exponent = (int)(left_exp ? left_exp : 1u) + (int)(right_exp ? right_exp : 1u) - 300;
  product = left_sig * right_sig;

  top = 63;
  while (((product >> top) & 1u) == 0) top--;

  /* Keep 24 bits, or fewer below the smallest normal */
  quantum = top + exponent - 23;
  if (quantum < -149) quantum = -149;
  drop = quantum - exponent;
  if (drop <= 0) {
    kept = product << (-drop);
  } else if (drop >= 64) {
    kept = 0;
  } else {
    kept = product >> drop;
    rest = product & ((1ull << drop) - 1u);
    half = 1ull << (drop - 1);
    if (rest > half || (rest == half && (kept & 1u))) kept++;
  }
  if (kept >= (1ull << 24)) {
    kept >>= 1;
    quantum++;
  }
  if (kept == 0) return sign;
  if (kept < (1ull << 23)) return sign | (uint32_t)kept;
  if (quantum + 150 >= (int)POOL_FP32_EXP_ONES) return sign | 0x7F800000u;
  return sign | ((uint32_t)(quantum + 150) << 23) | ((uint32_t)kept & POOL_FP32_MAN_MASK);
}

/* Describe how the product rounds to FP32 */
unsigned int bzt_pool_ref_fp32_mul_class(unsigned int left, unsigned int right) {
  double exact = (double)pool_float_of(left) * (double)pool_float_of(right);
  float product = (float)exact;
  unsigned int flags = 0;
  if (isnan(exact)) return POOL_CLASS_NAN;
  if (isinf(product) && !isinf(exact)) flags |= POOL_CLASS_OVERFLOW;
  if (product == 0.0f) flags |= POOL_CLASS_ZERO;
  if (product != 0.0f && fabsf(product) < 1.17549435e-38f) flags |= POOL_CLASS_SUBNORMAL;
  if (!isinf(product) && (double)product != exact) {
    float toward = nextafterf(product, (exact > (double)product) ? INFINITY : -INFINITY);
    flags |= POOL_CLASS_INEXACT;
    if (!isinf(toward) && fabs(exact - (double)product) == fabs((double)toward - exact)) {
      flags |= POOL_CLASS_TIE;
    }
    if (fabs((double)product) > fabs(exact)) flags |= POOL_CLASS_UP;
  }
  return flags;
}

/* Tell whether the exact product lies halfway between two FP32 values */
int bzt_pool_ref_fp32_mul_tie(unsigned int left, unsigned int right) {
  return (bzt_pool_ref_fp32_mul_class(left, right) & POOL_CLASS_TIE) != 0;
}

/*
 * Round to BF16 by comparing the distances to the two neighbours in double,
 * where both are exact. The neighbour above the largest finite value counts
 * as 2^128, which gives infinity exactly when IEEE overflow asks for it.
 */
unsigned int bzt_pool_ref_bf16_round_exact(unsigned int value) {
  uint32_t below;
  uint32_t above;
  double exact;
  double low;
  double high;
  double to_low;
  double to_high;
  if (pool_is_nan(value)) return POOL_BF16_QUIET_NAN;
  below = value & 0xFFFF0000u;
  if (below == value) return below >> 16;
  above = below + 0x10000u;
  exact = fabs((double)pool_float_of(value));
  low = fabs((double)pool_float_of(below));
  high = ((above & 0x7FFFFFFFu) == 0x7F800000u) ? ldexp(1.0, 128)
                                                  : fabs((double)pool_float_of(above));
  to_low = exact - low;
  to_high = high - exact;
  if (to_low < to_high) return below >> 16;
  if (to_high < to_low) return above >> 16;
  return ((below >> 16) & 1u) ? (above >> 16) : (below >> 16);
}

/* Ties of the BF16 rounding: the discarded half is exactly one half */
unsigned int bzt_pool_ref_bf16_tie(unsigned int value) {
  if (((value >> 23) & POOL_FP32_EXP_ONES) == POOL_FP32_EXP_ONES) return 0;
  return (value & 0xFFFFu) == 0x8000u;
}

/* Check that the host keeps subnormals, rounds to nearest even and overflows */
int bzt_pool_ref_env_check(void) {
  if (bzt_ref_fp32_mul(0x00000003u, 0x3F000000u) != 0x00000002u) return 1;
  if (bzt_pool_ref_fp32_mul_double(0x00000001u, 0x3F000000u) != 0x00000000u) return 2;
  if (bzt_pool_ref_fp32_mul_double(0x7F7FFFFFu, 0x40000000u) != 0x7F800000u) return 3;
  if (bzt_pool_ref_fp32_mul_double(0x00800000u, 0x3F000000u) != 0x00400000u) return 4;
  if (bzt_ref_fp32_mul(0x00000001u, 0x3F800000u) != 0x00000001u) return 5;
  if (bzt_ref_fp32_mul(0x00800000u, 0x3F000000u) != 0x00400000u) return 6;
  if (bzt_ref_fp32_mul(0x3F400800u, 0x3FC01000u) != 0x3F901200u) return 7;
  if (bzt_ref_fp32_mul(0x3F401800u, 0x3FC01000u) != 0x3F901E02u) return 8;
  if (bzt_ref_fp32_mul(0x7F800000u, 0x00000000u) != POOL_FP32_QUIET_NAN) return 9;
  return 0;
}

/* Compare the shared routine with the exact paths on random operands, return mismatches */
static uint32_t cross_state;

static uint32_t cross_random(void) {
  cross_state ^= cross_state << 13;
  cross_state ^= cross_state >> 17;
  cross_state ^= cross_state << 5;
  return cross_state;
}

int bzt_pool_ref_cross_check(unsigned int seed, int count) {
  int mismatches = 0;
  cross_state = seed | 1u;
  for (int index = 0; index < count; index++) {
    uint32_t left = cross_random();
    uint32_t right = cross_random();
    uint32_t mode = cross_random() & 7u;
    /* Steer some operands towards the subnormal, overflow and tie ranges */
    if (mode == 1) left &= 0x80FFFFFFu;
    if (mode == 2) right = (right & 0x807FFFFFu) | 0x3F000000u;
    if (mode == 3) left = (left & 0x80FFF800u) | 0x3F000800u;
    if (mode == 4) right = (right & 0xC0FFF000u) | 0x3F800000u;
    if (mode == 5) left = (left & 0x8FFFFFFFu) | 0x60000000u;
    if (mode == 6) left &= 0xFFFF0000u;
    if (bzt_ref_fp32_mul(left, right) != bzt_pool_ref_fp32_mul_exact(left, right)) mismatches++;
    if (bzt_ref_bf16_round(left) != bzt_pool_ref_bf16_round_exact(left)) mismatches++;
  }
  return mismatches;
}

#ifdef __cplusplus
}
#endif
