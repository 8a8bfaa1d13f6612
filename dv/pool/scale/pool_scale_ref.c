/* Reference FP32 products and BF16 rounding for the scale test */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FP32_QUIET_NAN 0x7FC00000u
#define BF16_QUIET_NAN 0x7FC0u

/* Flags returned by pool_ref_mul_class */
#define CLASS_TIE 1u
#define CLASS_SUBNORMAL 2u
#define CLASS_OVERFLOW 4u
#define CLASS_NAN 8u
#define CLASS_INEXACT 16u
#define CLASS_ZERO 32u
#define CLASS_UP 64u

static float float_of(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t bits_of(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* Single-precision product, round to nearest even, subnormals kept */
unsigned int pool_ref_mul(unsigned int weight, unsigned int element) {
  volatile float left = float_of(weight);
  volatile float right = float_of(element);
  volatile float product = left * right;
  if (isnan(product)) return FP32_QUIET_NAN;
  return bits_of(product);
}

/*
 * The same product by another path: the double product of two floats is
 * exact, and its conversion to float is one correctly rounded step.
 */
unsigned int pool_ref_mul_double(unsigned int weight, unsigned int element) {
  volatile double exact = (double)float_of(weight) * (double)float_of(element);
  volatile float product = (float)exact;
  if (isnan(product)) return FP32_QUIET_NAN;
  return bits_of(product);
}

/* Describe how the product rounds to FP32 */
unsigned int pool_ref_mul_class(unsigned int weight, unsigned int element) {
  double exact = (double)float_of(weight) * (double)float_of(element);
  float product = (float)exact;
  unsigned int flags = 0;
  if (isnan(exact)) return CLASS_NAN;
  if (isinf(product) && !isinf(exact)) flags |= CLASS_OVERFLOW;
  if (product == 0.0f) flags |= CLASS_ZERO;
  if (product != 0.0f && fabsf(product) < 1.17549435e-38f) flags |= CLASS_SUBNORMAL;
  if (!isinf(product) && (double)product != exact) {
    float toward = nextafterf(product, (exact > (double)product) ? INFINITY : -INFINITY);
    flags |= CLASS_INEXACT;
    if (!isinf(toward) &&
        fabs(exact - (double)product) == fabs((double)toward - exact)) {
      flags |= CLASS_TIE;
    }
    if (fabs((double)product) > fabs(exact)) flags |= CLASS_UP;
  }
  return flags;
}

/* Round FP32 to BF16, nearest even, overflow to infinity, canonical NaN */
unsigned int pool_ref_bf16(unsigned int value) {
  uint32_t bits = value;
  if (((bits >> 23) & 0xFFu) == 0xFFu && (bits & 0x7FFFFFu) != 0) return BF16_QUIET_NAN;
  bits += 0x7FFFu + ((bits >> 16) & 1u);
  return bits >> 16;
}

/* The same rounding by scaling to an integer at the BF16 quantum */
unsigned int pool_ref_bf16_scaled(unsigned int value) {
  double magnitude = fabs((double)float_of(value));
  uint32_t sign = (value >> 16) & 0x8000u;
  double quantum;
  double rounded;
  int exponent;
  float narrow;
  if (isnan(magnitude)) return BF16_QUIET_NAN;
  if (isinf(magnitude)) return sign | 0x7F80u;
  if (magnitude == 0.0) return sign;
  frexp(magnitude, &exponent);
  /* Eight significant bits in the normal range, 2^-133 below it */
  quantum = ldexp(1.0, (exponent - 1 < -126 ? -126 : exponent - 1) - 7);
  rounded = nearbyint(magnitude / quantum) * quantum;
  if (rounded >= ldexp(1.0, 128)) return sign | 0x7F80u;
  narrow = (float)rounded;
  return sign | (bits_of(narrow) >> 16);
}

/* Ties of the BF16 rounding: the discarded half is exactly one half */
unsigned int pool_ref_bf16_tie(unsigned int value) {
  if (((value >> 23) & 0xFFu) == 0xFFu) return 0;
  return (value & 0xFFFFu) == 0x8000u;
}

#ifdef __cplusplus
}
#endif
