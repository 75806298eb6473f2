/* Binary32 steps of the reference model */

#include <float.h>
#include <stdint.h>
#include <string.h>

/* Some simulators build this file as C++ */
#ifdef __cplusplus
#define ION_STATIC_ASSERT static_assert
extern "C" {
#else
#define ION_STATIC_ASSERT _Static_assert
#endif

/* Every operation must round to binary32, so x87 extended evaluation is refused */
ION_STATIC_ASSERT(FLT_EVAL_METHOD == 0, "float arithmetic must be evaluated in binary32");

#define CANON_NAN 0x7FC00000u
#define BF16_CANON_NAN 0x7FC0u

/* Convert between bit patterns and float */
static float as_float(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t as_bits(float value)
{
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* Classify by bit pattern */
static int is_nan(uint32_t v)
{
  return (v & 0x7F800000u) == 0x7F800000u && (v & 0x007FFFFFu) != 0;
}

static int is_inf(uint32_t v)
{
  return (v & 0x7FFFFFFFu) == 0x7F800000u;
}

static uint32_t canon(uint32_t v)
{
  return is_nan(v) ? CANON_NAN : v;
}

/* Round a single binary32 operation and canonicalize NaN. The volatile
   store keeps the compiler from folding steps together. */
static uint32_t add32(uint32_t a, uint32_t b)
{
  volatile float sum = as_float(a) + as_float(b);
  return canon(as_bits(sum));
}

static uint32_t sub32(uint32_t a, uint32_t b)
{
  return add32(a, b ^ 0x80000000u);
}

static uint32_t mul32(uint32_t a, uint32_t b)
{
  volatile float product = as_float(a) * as_float(b);
  return canon(as_bits(product));
}

/* Drop the sign of a zero */
static uint32_t plus_zero(uint32_t v)
{
  return v == 0x80000000u ? 0u : v;
}

/* Opposite infinities or any NaN */
static int poisons(uint32_t a, uint32_t b)
{
  return is_nan(a) || is_nan(b) || (is_inf(a) && is_inf(b) && ((a ^ b) & 0x80000000u));
}

unsigned int ion_fp_mul_bf16(unsigned int x16, unsigned int w16)
{
  return mul32((x16 & 0xFFFFu) << 16, (w16 & 0xFFFFu) << 16);
}

unsigned int ion_fp_add(unsigned int a, unsigned int b)
{
  return add32(a, b);
}

void ion_fp_kahan(unsigned int s, unsigned int c, unsigned int p, unsigned int *s_out,
                  unsigned int *c_out)
{
  uint32_t y;
  uint32_t t;
  uint32_t z;

  if (poisons(s, p)) {
    *s_out = CANON_NAN;
    *c_out = 0;
    return;
  }
  if (is_inf(s)) {
    *s_out = s;
    *c_out = c;
    return;
  }
  if (is_inf(p)) {
    *s_out = p;
    *c_out = 0;
    return;
  }

  y = add32(p, c);
  t = add32(s, y);
  if (is_inf(t)) {
    *s_out = t;
    *c_out = 0;
    return;
  }
  z = sub32(t, s);
  *c_out = sub32(y, z);
  *s_out = t;
}

/* Kahan update with a low product part, for Q8 rows in weighted-sum mode */
void ion_fp_kahan_lo(unsigned int s, unsigned int c, unsigned int p_hi, unsigned int p_lo,
                     unsigned int *s_out, unsigned int *c_out)
{
  uint32_t y;
  uint32_t t;
  uint32_t z;

  if (poisons(s, p_hi)) {
    *s_out = CANON_NAN;
    *c_out = 0;
    return;
  }
  if (is_inf(s)) {
    *s_out = s;
    *c_out = c;
    return;
  }
  if (is_inf(p_hi)) {
    *s_out = p_hi;
    *c_out = 0;
    return;
  }

  y = add32(p_hi, c);
  t = add32(s, y);
  if (is_inf(t)) {
    *s_out = t;
    *c_out = 0;
    return;
  }
  z = sub32(t, s);
  *c_out = add32(sub32(y, z), p_lo);
  *s_out = t;
}

/* Dequantize one Q8 code */
unsigned int ion_fp_dequant(unsigned int q, unsigned int scale, unsigned int bias)
{
  return add32(mul32(scale, as_bits((float)(q & 0xFFu))), bias);
}

/* Split w*x into p_hi and the remainder p_lo. The product of a binary32 and a
   bfloat16 value has at most 32 significant bits, so the double product and
   the double difference are exact and only the final cast rounds. */
void ion_fp_mul_split(unsigned int x, unsigned int w16, unsigned int *p_hi, unsigned int *p_lo)
{
  uint32_t w;
  uint32_t hi;
  volatile double product;
  volatile double remainder;
  volatile float low;

  w = (w16 & 0xFFFFu) << 16;
  hi = mul32(x, w);
  *p_hi = hi;
  if (is_nan(hi) || is_inf(hi)) {
    *p_lo = 0;
    return;
  }
  product = (double)as_float(x) * (double)as_float(w);
  remainder = product - (double)as_float(hi);
  low = (float)remainder;
  *p_lo = as_bits(low);
}

/* Canonical NaN, other values as they are */
unsigned int ion_fp_canon(unsigned int x)
{
  return canon(x);
}

unsigned int ion_fp_max(unsigned int a, unsigned int b)
{
  if (is_nan(a) || is_nan(b)) {
    return CANON_NAN;
  }
  if ((a == 0u && b == 0x80000000u) || (a == 0x80000000u && b == 0u)) {
    return 0u;
  }
  return as_float(b) > as_float(a) ? b : a;
}

void ion_fp_node(unsigned int s1, unsigned int c1, unsigned int s2, unsigned int c2,
                 unsigned int *s, unsigned int *c)
{
  uint32_t big;
  uint32_t small;
  uint32_t sum;
  uint32_t z;
  uint32_t e;

  if (poisons(s1, s2)) {
    *s = CANON_NAN;
    *c = 0;
    return;
  }
  if (is_inf(s1)) {
    *s = s1;
    *c = 0;
    return;
  }
  if (is_inf(s2)) {
    *s = s2;
    *c = 0;
    return;
  }

  /* Order by magnitude bits */
  if ((s1 & 0x7FFFFFFFu) >= (s2 & 0x7FFFFFFFu)) {
    big = s1;
    small = s2;
  } else {
    big = s2;
    small = s1;
  }

  sum = add32(big, small);
  if (is_inf(sum)) {
    *s = sum;
    *c = 0;
    return;
  }
  z = sub32(sum, big);
  e = sub32(small, z);
  *c = add32(add32(c1, c2), e);
  *s = sum;
}

void ion_fp_pass(unsigned int s, unsigned int c, unsigned int *s_out, unsigned int *c_out)
{
  *s_out = plus_zero(s);
  *c_out = plus_zero(c);
}

unsigned int ion_fp_final(unsigned int s, unsigned int c)
{
  return add32(s, c);
}

unsigned int ion_fp_to_bf16(unsigned int v)
{
  if (is_nan(v)) {
    return BF16_CANON_NAN;
  }
  return (unsigned int)(((uint64_t)v + 0x7FFFu + ((v >> 16) & 1u)) >> 16) & 0xFFFFu;
}

#ifdef __cplusplus
}
#endif
