/* Binary32 steps of the PQ reference model */

#include <float.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
#define ION_PQ_STATIC_ASSERT static_assert
extern "C" {
#else
#define ION_PQ_STATIC_ASSERT _Static_assert
#endif

/* Every float operation must round once to binary32, so x87 extended evaluation is refused */
ION_PQ_STATIC_ASSERT(FLT_EVAL_METHOD == 0, "float arithmetic must be evaluated in binary32");

#define PQ_CANON_NAN 0x7FC00000u
#define PQ_MAX_TERMS 32

static float pq_as_float(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t pq_as_bits(float value)
{
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static uint32_t pq_canon(uint32_t v)
{
  if ((v & 0x7F800000u) == 0x7F800000u && (v & 0x007FFFFFu) != 0) return PQ_CANON_NAN;
  return v;
}

/* Widen a bfloat16 pattern to double, which holds it exactly */
static double pq_bf16_wide(uint32_t h)
{
  return (double)pq_as_float((h & 0xFFFFu) << 16);
}

/* Round an exact double once to binary32. The volatile store keeps the
   compiler from folding the conversion into a later step. */
static uint32_t pq_round(double exact)
{
  volatile float rounded = (float)exact;
  return pq_canon(pq_as_bits(rounded));
}

unsigned int ion_pq_add(unsigned int a, unsigned int b)
{
  volatile float sum = pq_as_float(a) + pq_as_float(b);
  return pq_canon(pq_as_bits(sum));
}

/* One rounding of the exact product; a product of two bfloat16 values is exact in double */
unsigned int ion_pq_mul(unsigned int a16, unsigned int b16)
{
  return pq_round(pq_bf16_wide(a16) * pq_bf16_wide(b16));
}

/* One rounding of the exact value -2ab, which is also exact in double */
unsigned int ion_pq_mul2(unsigned int a16, unsigned int b16)
{
  return pq_round(-2.0 * pq_bf16_wide(a16) * pq_bf16_wide(b16));
}

/* Element term of the lookup table, metric 0 inner product and 1 squared L2 */
unsigned int ion_pq_term(int metric, unsigned int q16, unsigned int c16)
{
  if (metric == 0) return ion_pq_mul(q16, c16);
  return ion_pq_add(ion_pq_mul(c16, c16), ion_pq_mul2(q16, c16));
}

/* Pairwise sum of n values in the fixed tree, n a power of two up to 32 */
unsigned int ion_pq_pair(int n, const unsigned int *values)
{
  uint32_t level[PQ_MAX_TERMS];
  int width;
  int i;

  if (n < 1 || n > PQ_MAX_TERMS || (n & (n - 1)) != 0) return 0xFFFFFFFFu;
  for (i = 0; i < n; i++) level[i] = values[i];
  for (width = n; width > 1; width /= 2) {
    for (i = 0; i < width / 2; i++) level[i] = ion_pq_add(level[2 * i], level[2 * i + 1]);
  }
  return level[0];
}

/* One lookup table entry from d query and codebook elements */
unsigned int ion_pq_lut_entry(int metric, int d, const unsigned int *q16, const unsigned int *c16)
{
  uint32_t terms[PQ_MAX_TERMS];
  int e;

  if (d < 1 || d > PQ_MAX_TERMS) return 0xFFFFFFFFu;
  for (e = 0; e < d; e++) terms[e] = ion_pq_term(metric, q16[e], c16[e]);
  return ion_pq_pair(d, terms);
}

#ifdef __cplusplus
}
#endif
