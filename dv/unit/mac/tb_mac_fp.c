#include <math.h>
#include <string.h>

/* Verilator compiles this file as C++, and the imports need C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

#define FP32_NAN 0x7FC00000u

static float fp8_value(unsigned bits, int e5m2) {
  int mantissa_bits = e5m2 ? 2 : 3;
  int bias = e5m2 ? 15 : 7;
  unsigned top = e5m2 ? 31u : 15u;
  unsigned exponent = (bits >> mantissa_bits) & top;
  unsigned mantissa = bits & ((1u << mantissa_bits) - 1u);
  float magnitude;

  if (!e5m2 && exponent == top && mantissa == 7u)
    magnitude = NAN;
  else if (e5m2 && exponent == top)
    magnitude = mantissa ? NAN : INFINITY;
  else if (exponent == 0u)
    magnitude = ldexpf((float)mantissa, 1 - bias - mantissa_bits);
  else
    magnitude = ldexpf((float)((1u << mantissa_bits) | mantissa), (int)exponent - bias - mantissa_bits);
  return (bits & 0x80u) ? -magnitude : magnitude;
}

static unsigned float_bits(float value) {
  unsigned bits;
  if (isnan(value)) return FP32_NAN;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* One FP8 lane: the exact product, written on init or added to the old psum in binary32.
   A zero weight of either sign gives -0 whatever the iact. */
int tb_fp8_lane(int e5m2, int x, int w, int old, int init) {
  float product = -0.0f;
  float previous;
  unsigned old_bits = (unsigned)old;

  if ((w & 0x7F) != 0)
    product = fp8_value((unsigned)x & 0xFFu, e5m2) * fp8_value((unsigned)w & 0xFFu, e5m2);
  if (init) return (int)float_bits(product);
  memcpy(&previous, &old_bits, sizeof previous);
  return (int)float_bits(previous + product);
}

#ifdef __cplusplus
}
#endif
