/* Reference FP32 multiply and BF16 rounding of the pooling engine */

#include <math.h>
#include <stdint.h>
#include <string.h>

/* Keep C linkage when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define POOL_FP32_QUIET_NAN 0x7FC00000u
#define POOL_BF16_QUIET_NAN 0x7FC0u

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

/* Multiply in single precision, round to nearest even, subnormals kept */
unsigned int bzt_pool_ref_fp32_mul(unsigned int left, unsigned int right) {
  volatile float a = pool_float_of(left);
  volatile float b = pool_float_of(right);
  volatile float product = a * b;
  if (isnan(product)) return POOL_FP32_QUIET_NAN;
  return pool_bits_of(product);
}

/* Round an FP32 value to BF16, nearest even, overflow to infinity */
unsigned int bzt_pool_ref_bf16_round(unsigned int value) {
  uint32_t bits = value;
  if (isnan(pool_float_of(bits))) return POOL_BF16_QUIET_NAN;
  bits += 0x7FFFu + ((bits >> 16) & 1u);
  return bits >> 16;
}

#ifdef __cplusplus
}
#endif
