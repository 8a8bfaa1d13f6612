/* Reference FP32 and BF16 arithmetic */

#include <math.h>
#include <stdint.h>
#include <string.h>

/* Keep C linkage when a simulator builds this file as C++ */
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

/* Add in single precision, round to nearest even, subnormals kept */
unsigned int bzt_ref_fp32_add(unsigned int row, unsigned int grad) {
  volatile float left = float_of(row);
  volatile float right = float_of(grad);
  volatile float sum = left + right;
  if (isnan(sum)) return FP32_QUIET_NAN;
  return bits_of(sum);
}

/* Multiply in single precision, round to nearest even, subnormals kept */
unsigned int bzt_ref_fp32_mul(unsigned int left, unsigned int right) {
  volatile float a = float_of(left);
  volatile float b = float_of(right);
  volatile float product = a * b;
  if (isnan(product)) return FP32_QUIET_NAN;
  return bits_of(product);
}

/* Round FP32 to BF16, nearest even, overflow to infinity, canonical NaN */
unsigned int bzt_ref_bf16_round(unsigned int value) {
  uint32_t bits = value;
  if (isnan(float_of(bits))) return BF16_QUIET_NAN;
  bits += 0x7FFFu + ((bits >> 16) & 1u);
  return bits >> 16;
}

/*
 * Add two BF16 values. The single-precision sum of two BF16 operands rounded
 * again to BF16 equals the exactly rounded sum, because 24 >= 2 x 8 + 2 and
 * every BF16 subnormal is exact in FP32.
 */
unsigned int bzt_ref_bf16_add(unsigned int row, unsigned int grad) {
  volatile float left = float_of((row & 0xFFFFu) << 16);
  volatile float right = float_of((grad & 0xFFFFu) << 16);
  volatile float sum = left + right;
  return bzt_ref_bf16_round(bits_of(sum));
}

/* Add one 32-bit word of a row in its format (0 FP32, 1 BF16) */
unsigned int bzt_ref_word_add(int format, unsigned int row, unsigned int grad) {
  if (format == 0) return bzt_ref_fp32_add(row, grad);
  return (bzt_ref_bf16_add(row >> 16, grad >> 16) << 16) | bzt_ref_bf16_add(row, grad);
}

/*
 * Multiply by 2^-shift. The power of two is exact for shift up to 126, so
 * the product is rounded once, which matters only for a subnormal result.
 */
unsigned int bzt_ref_fp32_scale(unsigned int value, int shift) {
  return bzt_ref_fp32_mul(value, (uint32_t)(127 - shift) << 23);
}

/* Square root, correctly rounded, sqrt(-0) = -0 */
unsigned int bzt_ref_fp32_sqrt(unsigned int value) {
  volatile float operand = float_of(value);
  volatile float root = sqrtf(operand);
  if (isnan(root)) return FP32_QUIET_NAN;
  return bits_of(root);
}

/* Divide, correctly rounded */
unsigned int bzt_ref_fp32_div(unsigned int dividend, unsigned int divisor) {
  volatile float a = float_of(dividend);
  volatile float b = float_of(divisor);
  volatile float quotient = a / b;
  if (isnan(quotient)) return FP32_QUIET_NAN;
  return bits_of(quotient);
}

/* Negate. A NaN stays the canonical quiet NaN, never its negation. */
unsigned int bzt_ref_fp32_neg(unsigned int value) {
  if (isnan(float_of(value))) return FP32_QUIET_NAN;
  return value ^ 0x80000000u;
}

/* Adagrad factor lr / (sqrt(m) + eps), each of the three steps rounded */
unsigned int bzt_ref_ada_rate(unsigned int m, unsigned int lr, unsigned int eps) {
  return bzt_ref_fp32_div(lr, bzt_ref_fp32_add(bzt_ref_fp32_sqrt(m), eps));
}

#ifdef __cplusplus
}
#endif
