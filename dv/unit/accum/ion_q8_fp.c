/* Binary32 steps of Q8 rows */

#include <float.h>
#include <stdint.h>
#include <string.h>

/* Some simulators build this file as C++ */
#ifdef __cplusplus
#define ION_Q8_STATIC_ASSERT static_assert
extern "C" {
#else
#define ION_Q8_STATIC_ASSERT _Static_assert
#endif

/* Every operation must round once to its own format */
ION_Q8_STATIC_ASSERT(FLT_EVAL_METHOD == 0, "float arithmetic must be evaluated in its own format");

#define Q8_CANON_NAN 0x7FC00000u

/* Convert between bit patterns and float */
static float q8_as_float(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t q8_as_bits(float value)
{
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* Classify by bit pattern */
static int q8_is_nan(uint32_t v)
{
  return (v & 0x7F800000u) == 0x7F800000u && (v & 0x007FFFFFu) != 0;
}

static int q8_is_inf(uint32_t v)
{
  return (v & 0x7FFFFFFFu) == 0x7F800000u;
}

static int q8_non_finite(uint32_t v)
{
  return (v & 0x7F800000u) == 0x7F800000u;
}

static uint32_t q8_canon(uint32_t v)
{
  return q8_is_nan(v) ? Q8_CANON_NAN : v;
}

/* Round one binary32 operation. The volatile store keeps the compiler from
   folding steps together. */
static uint32_t q8_add(uint32_t a, uint32_t b)
{
  volatile float sum = q8_as_float(a) + q8_as_float(b);
  return q8_canon(q8_as_bits(sum));
}

static uint32_t q8_sub(uint32_t a, uint32_t b)
{
  return q8_add(a, b ^ 0x80000000u);
}

static int q8_poisons(uint32_t a, uint32_t b)
{
  return q8_is_nan(a) || q8_is_nan(b) ||
         (q8_is_inf(a) && q8_is_inf(b) && ((a ^ b) & 0x80000000u));
}

/* p_hi = mul(x, wide(w)) */
unsigned int ion_q8_product(unsigned int x, unsigned int w16)
{
  volatile float product = q8_as_float(x) * q8_as_float((w16 & 0xFFFFu) << 16);
  return q8_canon(q8_as_bits(product));
}

/* p_lo = RN(w * x - p_hi), from the exact product held in double */
unsigned int ion_q8_remainder(unsigned int x, unsigned int w16)
{
  uint32_t high = ion_q8_product(x, w16);
  volatile double exact;
  volatile float rounded;

  if (q8_non_finite(x) || q8_non_finite(high)) {
    return 0;
  }
  exact = (double)q8_as_float(x) * (double)q8_as_float((w16 & 0xFFFFu) << 16);
  rounded = (float)(exact - (double)q8_as_float(high));
  return q8_as_bits(rounded);
}

/* Kahan step of a Q8 weighted row, which adds p_lo into the new compensation */
void ion_q8_kahan(unsigned int s, unsigned int c, unsigned int p_hi, unsigned int p_lo,
                  unsigned int *s_out, unsigned int *c_out)
{
  uint32_t y;
  uint32_t t;
  uint32_t z;

  if (q8_poisons(s, p_hi)) {
    *s_out = Q8_CANON_NAN;
    *c_out = 0;
    return;
  }
  if (q8_is_inf(s)) {
    *s_out = s;
    *c_out = c;
    return;
  }
  if (q8_is_inf(p_hi)) {
    *s_out = p_hi;
    *c_out = 0;
    return;
  }

  y = q8_add(p_hi, c);
  t = q8_add(s, y);
  if (q8_is_inf(t)) {
    *s_out = t;
    *c_out = 0;
    return;
  }
  z = q8_sub(t, s);
  *c_out = q8_add(q8_sub(y, z), p_lo);
  *s_out = t;
}

#ifdef __cplusplus
}
#endif
