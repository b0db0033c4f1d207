#include <math.h>
#include <string.h>

/* Verilator compiles this file as C++, and the imports need C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

#define FP32_NAN 0x7FC00000u
#define FP32_SIGN 0x80000000u
#define FP32_EXPONENT 0x7F800000u

/* A zero exponent field reads as a zero of the same sign. */
static float flushed_value(unsigned bits) {
  float value;
  if ((bits & FP32_EXPONENT) == 0u) bits &= FP32_SIGN;
  memcpy(&value, &bits, sizeof value);
  return value;
}

/*
 * One binary32 add of the FP8 accumulation rules, on the host's IEEE 754
 * adder with round to nearest even. Operands are normal or zero after the
 * flush, so a sum below 2^-126 is exact and only its sign is kept.
 */
unsigned tb_fp32_add(unsigned a, unsigned b) {
  volatile float sum = flushed_value(a) + flushed_value(b);
  unsigned bits;

  if (isnan(sum)) return FP32_NAN;
  memcpy(&bits, (const void *)&sum, sizeof bits);
  if ((bits & FP32_EXPONENT) == 0u) bits &= FP32_SIGN;
  return bits;
}

/* The same add with subnormal operands and results kept, as IEEE 754 has it. */
unsigned tb_fp32_add_subnormal(unsigned a, unsigned b) {
  float x;
  float y;
  volatile float sum;
  unsigned bits;

  memcpy(&x, &a, sizeof x);
  memcpy(&y, &b, sizeof y);
  sum = x + y;
  if (isnan(sum)) return FP32_NAN;
  memcpy(&bits, (const void *)&sum, sizeof bits);
  return bits;
}

#ifdef __cplusplus
}
#endif
