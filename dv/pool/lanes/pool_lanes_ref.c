/* Reference FP32 multiply and BF16 rounding for the pooling lanes */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FP32_QUIET_NAN 0x7FC00000u
#define BF16_QUIET_NAN 0x7FC0u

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

static int is_nan_bits(uint32_t bits) {
  return ((bits >> 23) & 0xFFu) == 0xFFu && (bits & 0x7FFFFFu) != 0;
}

/*
 * Multiply in double, which holds the 48-bit product of two FP32
 * significands exactly, then round once to FP32 by the cast.
 */
unsigned int ref_pool_mul(unsigned int a, unsigned int b) {
  volatile double left = (double)float_of(a);
  volatile double right = (double)float_of(b);
  volatile double exact = left * right;
  volatile float product = (float)exact;
  if (isnan(product)) return FP32_QUIET_NAN;
  return bits_of(product);
}

/* The same product from the host's single-precision multiply */
unsigned int ref_pool_mul_float(unsigned int a, unsigned int b) {
  volatile float left = float_of(a);
  volatile float right = float_of(b);
  volatile float product = left * right;
  if (isnan(product)) return FP32_QUIET_NAN;
  return bits_of(product);
}

/*
 * Round to BF16 by comparing the distances to the two neighbours in double,
 * where both are exact. The neighbour above the largest finite value counts
 * as 2^128, which gives infinity exactly when IEEE overflow asks for it.
 */
unsigned int ref_pool_narrow(unsigned int value) {
  uint32_t below;
  uint32_t above;
  double exact;
  double low;
  double high;
  double to_low;
  double to_high;
  if (is_nan_bits(value)) return BF16_QUIET_NAN;
  below = value & 0xFFFF0000u;
  if (below == value) return below >> 16;
  above = below + 0x10000u;
  exact = fabs((double)float_of(value));
  low = fabs((double)float_of(below));
  high = ((above & 0x7FFFFFFFu) == 0x7F800000u) ? ldexp(1.0, 128)
                                                  : fabs((double)float_of(above));
  to_low = exact - low;
  to_high = high - exact;
  if (to_low < to_high) return below >> 16;
  if (to_high < to_low) return above >> 16;
  return ((below >> 16) & 1u) ? (above >> 16) : (below >> 16);
}

/* The usual integer form of the same rounding */
unsigned int ref_pool_narrow_bits(unsigned int value) {
  uint32_t bits = value;
  if (is_nan_bits(bits)) return BF16_QUIET_NAN;
  bits += 0x7FFFu + ((bits >> 16) & 1u);
  return bits >> 16;
}

/* Tell whether the exact product lies halfway between two FP32 values */
int ref_pool_mul_tie(unsigned int a, unsigned int b) {
  volatile double exact = (double)float_of(a) * (double)float_of(b);
  float rounded;
  float other;
  if (isnan(exact) || isinf(exact) || exact == 0.0) return 0;
  rounded = (float)exact;
  if (isinf(rounded) || (double)rounded == exact) return 0;
  other = nextafterf(rounded, ((double)rounded < exact) ? INFINITY : -INFINITY);
  if (isinf(other)) return 0;
  return fabs(exact - (double)rounded) == fabs((double)other - exact);
}

/* Report whether the host multiplies and converts with IEEE defaults */
int ref_pool_env_check(void) {
  /* Subnormal product, tie to even, overflow */
  if (ref_pool_mul_float(0x00000003u, 0x3F000000u) != 0x00000002u) return 1;
  if (ref_pool_mul(0x00000001u, 0x3F000000u) != 0x00000000u) return 2;
  if (ref_pool_mul(0x7F7FFFFFu, 0x40000000u) != 0x7F800000u) return 3;
  if (ref_pool_mul(0x00800000u, 0x3F000000u) != 0x00400000u) return 4;
  return 0;
}

#ifdef __cplusplus
}
#endif
