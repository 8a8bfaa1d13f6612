/* Pooling unit test arithmetic */

#include <math.h>
#include <stdint.h>
#include <string.h>

/* Keep C linkage when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define FP32_QUIET_NAN 0x7FC00000u
#define BF16_QUIET_NAN 0x7FC0u
#define FP32_EXP_ONES 0xFFu
#define FP32_MAN_MASK 0x7FFFFFu
#define FP32_SIGN 0x80000000u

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

/* Multiply in single precision on the host, canonical NaN */
unsigned int pool_unit_mul(unsigned int a, unsigned int b) {
  volatile float left = float_of(a);
  volatile float right = float_of(b);
  volatile float product = left * right;
  if (isnan(product)) return FP32_QUIET_NAN;
  return bits_of(product);
}

static int is_nan(uint32_t x) {
  return ((x >> 23) & FP32_EXP_ONES) == FP32_EXP_ONES && (x & FP32_MAN_MASK) != 0;
}

static int is_inf(uint32_t x) {
  return ((x >> 23) & FP32_EXP_ONES) == FP32_EXP_ONES && (x & FP32_MAN_MASK) == 0;
}

static int is_zero(uint32_t x) { return (x & ~FP32_SIGN) == 0; }

/*
 * Multiply with integers only: the exact 48-bit product of the significands,
 * then one rounding to nearest even at the FP32 or subnormal quantum. It does
 * not depend on the host's floating-point state.
 */
unsigned int pool_unit_mul_exact(unsigned int a, unsigned int b) {
  uint32_t sign = (a ^ b) & FP32_SIGN;
  uint32_t a_exp = (a >> 23) & FP32_EXP_ONES;
  uint32_t b_exp = (b >> 23) & FP32_EXP_ONES;
  uint64_t a_sig, b_sig, product, kept, rest, half;
  int exponent, top, quantum, drop;

  if (is_nan(a) || is_nan(b)) return FP32_QUIET_NAN;
  if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) return FP32_QUIET_NAN;
  if (is_inf(a) || is_inf(b)) return sign | 0x7F800000u;
  if (is_zero(a) || is_zero(b)) return sign;

  /* Value of each operand is sig x 2^(exp - 150), subnormals at exp 1 */
  a_sig = (a & FP32_MAN_MASK) | (a_exp ? 0x800000u : 0u);
  b_sig = (b & FP32_MAN_MASK) | (b_exp ? 0x800000u : 0u);
  exponent = (int)(a_exp ? a_exp : 1u) + (int)(b_exp ? b_exp : 1u) - 300;
  product = a_sig * b_sig;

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
  if (quantum + 150 >= (int)FP32_EXP_ONES) return sign | 0x7F800000u;
  return sign | ((uint32_t)(quantum + 150) << 23) | ((uint32_t)kept & FP32_MAN_MASK);
}

/* Round FP32 to BF16, nearest even, canonical NaN, overflow to infinity */
unsigned int pool_unit_narrow(unsigned int value) {
  uint32_t bits = value;
  if (is_nan(bits)) return BF16_QUIET_NAN;
  bits += 0x7FFFu + ((bits >> 16) & 1u);
  return bits >> 16;
}

/* Round FP32 to BF16 from the exact value, by comparing both neighbours */
unsigned int pool_unit_narrow_exact(unsigned int value) {
  uint32_t below = value & 0xFFFF0000u;
  uint32_t rest = value & 0xFFFFu;
  uint32_t result;
  if (is_nan(value)) return BF16_QUIET_NAN;
  if (is_inf(value)) return value >> 16;
  if (rest < 0x8000u) {
    result = below;
  } else if (rest > 0x8000u) {
    result = below + 0x10000u;
  } else {
    result = ((below >> 16) & 1u) ? below + 0x10000u : below;
  }
  return result >> 16;
}

/* Check that the host keeps subnormals and rounds to nearest even */
int pool_unit_env_check(void) {
  if (pool_unit_mul(0x00000001u, 0x3F800000u) != 0x00000001u) return 1;
  if (pool_unit_mul(0x00800000u, 0x3F000000u) != 0x00400000u) return 2;
  if (pool_unit_mul(0x3F400800u, 0x3FC01000u) != 0x3F901200u) return 3;
  if (pool_unit_mul(0x3F401800u, 0x3FC01000u) != 0x3F901E02u) return 4;
  if (pool_unit_mul(0x7F800000u, 0x00000000u) != FP32_QUIET_NAN) return 5;
  return 0;
}

/* Compare the two multiply paths on random operands, return mismatches */
static uint32_t cross_state;

static uint32_t cross_random(void) {
  cross_state ^= cross_state << 13;
  cross_state ^= cross_state >> 17;
  cross_state ^= cross_state << 5;
  return cross_state;
}

int pool_unit_cross_check(unsigned int seed, int count) {
  int mismatches = 0;
  cross_state = seed | 1u;
  for (int index = 0; index < count; index++) {
    uint32_t a = cross_random();
    uint32_t b = cross_random();
    uint32_t mode = cross_random() & 7u;
    /* Steer some operands towards the subnormal, overflow and tie ranges */
    if (mode == 1) a &= 0x80FFFFFFu;
    if (mode == 2) b = (b & 0x807FFFFFu) | 0x3F000000u;
    if (mode == 3) a = (a & 0x80FFF800u) | 0x3F000800u;
    if (mode == 4) b = (b & 0xC0FFF000u) | 0x3F800000u;
    if (mode == 5) a = (a & 0x8FFFFFFFu) | 0x60000000u;
    if (mode == 6) a &= 0xFFFF0000u;
    if (pool_unit_mul(a, b) != pool_unit_mul_exact(a, b)) mismatches++;
    if (pool_unit_narrow(a) != pool_unit_narrow_exact(a)) mismatches++;
  }
  return mismatches;
}

#ifdef __cplusplus
}
#endif
