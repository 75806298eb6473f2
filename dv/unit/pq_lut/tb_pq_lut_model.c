/* Lookup table and score model of the PQ lookup table test */

#include <fenv.h>
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

/* Some simulators build this file as C++ */
#ifdef __cplusplus
#define TB_STATIC_ASSERT static_assert
extern "C" {
#else
#define TB_STATIC_ASSERT _Static_assert
#endif

/* Every float operation must round once to binary32 */
TB_STATIC_ASSERT(FLT_EVAL_METHOD == 0, "float arithmetic must be evaluated in binary32");

#define MAX_DIM 256
#define ROWS 256
#define MAX_SUB 32
#define CANON_NAN 0x7FC00000u

/* Binary32 sum with canonical NaN, from the block's shared model */
unsigned int ion_fp_add(unsigned int a, unsigned int b);

static uint16_t query[MAX_DIM];
static uint16_t codebook[ROWS][MAX_DIM];
static uint32_t lut[MAX_SUB][ROWS];
static uint8_t item_codes[MAX_SUB];

/* Convert between bit patterns and values */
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

static double bf16_value(uint32_t v16)
{
  return (double)as_float((v16 & 0xFFFFu) << 16);
}

static int is_nan(uint32_t v)
{
  return (v & 0x7F800000u) == 0x7F800000u && (v & 0x007FFFFFu) != 0;
}

/* Round an exact double once to binary32. The conversion rounds to nearest
   even, keeps subnormals and overflows to infinity under the default mode. */
static uint32_t round_once(double exact)
{
  volatile float rounded = (float)exact;
  uint32_t bits = as_bits(rounded);
  return is_nan(bits) ? CANON_NAN : bits;
}

/* Products of two bfloat16 values have at most 16 significant bits and an
   exponent within double's range, so the double product, and twice it, are
   exact. */
unsigned int tb_pq_mul(unsigned int a16, unsigned int b16)
{
  volatile double exact = bf16_value(a16) * bf16_value(b16);
  return round_once(exact);
}

unsigned int tb_pq_mul2(unsigned int a16, unsigned int b16)
{
  volatile double exact = -2.0 * bf16_value(a16) * bf16_value(b16);
  return round_once(exact);
}

/* Pairwise sum in place: level one adds 0+1, 2+3 and so on */
static uint32_t pair_sum(uint32_t *values, int count)
{
  int width;
  int index;

  for (width = count; width > 1; width /= 2) {
    for (index = 0; index < width / 2; index++) {
      values[index] = ion_fp_add(values[2 * index], values[2 * index + 1]);
    }
  }
  return values[0];
}

/* Load the job's operands */
void tb_pq_set_query(int element, unsigned int value)
{
  query[element & (MAX_DIM - 1)] = (uint16_t)value;
}

/* Two consecutive elements, the first in the low half */
void tb_pq_set_centroid_pair(int row, int element, unsigned int pair)
{
  codebook[row & (ROWS - 1)][element & (MAX_DIM - 2)] = (uint16_t)(pair & 0xFFFFu);
  codebook[row & (ROWS - 1)][(element & (MAX_DIM - 2)) + 1] = (uint16_t)(pair >> 16);
}

/* Build every entry of the table */
void tb_pq_build(int dim, int sub, int l2)
{
  uint32_t terms[MAX_DIM];
  int span = dim / sub;
  int subspace;
  int row;
  int index;

  for (row = 0; row < ROWS; row++) {
    for (subspace = 0; subspace < sub; subspace++) {
      for (index = 0; index < span; index++) {
        uint16_t q = query[subspace * span + index];
        uint16_t c = codebook[row][subspace * span + index];
        if (l2) {
          terms[index] = ion_fp_add(tb_pq_mul(c, c), tb_pq_mul2(q, c));
        } else {
          terms[index] = tb_pq_mul(q, c);
        }
      }
      lut[subspace][row] = pair_sum(terms, span);
    }
  }
}

unsigned int tb_pq_lut(int subspace, int row)
{
  return lut[subspace & (MAX_SUB - 1)][row & (ROWS - 1)];
}

/* Score one item from its codes */
void tb_pq_set_code(int subspace, int code)
{
  item_codes[subspace & (MAX_SUB - 1)] = (uint8_t)code;
}

unsigned int tb_pq_score(int sub)
{
  uint32_t entries[MAX_SUB];
  int subspace;

  for (subspace = 0; subspace < sub; subspace++) {
    entries[subspace] = lut[subspace][item_codes[subspace]];
  }
  return pair_sum(entries, sub);
}

/* Check that this host rounds as the model needs. Returns the number of
   failed checks. */
static int expect_bits(double exact, uint32_t bits)
{
  return round_once(exact) == bits ? 0 : 1;
}

int tb_pq_self_check(void)
{
  volatile double tiny = ldexp(1.0, -149);
  volatile double max_float = (double)FLT_MAX;
  int failures = 0;

  if (fegetround() != FE_TONEAREST) {
    failures++;
  }

  /* Ties below the normal range go to even */
  failures += expect_bits(1.5 * tiny, 0x00000002u);
  failures += expect_bits(2.5 * tiny, 0x00000002u);
  failures += expect_bits(0.5 * tiny, 0x00000000u);
  failures += expect_bits(-0.5 * tiny, 0x80000000u);
  failures += expect_bits(0.75 * tiny, 0x00000001u);
  failures += expect_bits(ldexp(1.5, -127), 0x00600000u);

  /* Overflow rounds to infinity only past half an ulp of the largest value */
  failures += expect_bits(max_float + ldexp(1.0, 103), 0x7F800000u);
  failures += expect_bits(max_float + ldexp(1.0, 102), 0x7F7FFFFFu);
  failures += expect_bits(-ldexp(1.0, 128), 0xFF800000u);

  /* The product rules, with the case where -2 times a rounded product differs */
  failures += tb_pq_mul(0x1A40u, 0x1A80u) != 0x00000002u;
  failures += tb_pq_mul2(0x1A40u, 0x1A80u) != 0x80000003u;
  failures += tb_pq_mul2(0x5F80u, 0x5F80u) != 0xFF800000u;
  failures += tb_pq_mul(0x7F80u, 0x0000u) != CANON_NAN;
  failures += tb_pq_mul2(0x3F80u, 0x0000u) != 0x80000000u;

  /* Subnormal sums are kept */
  failures += ion_fp_add(0x00000001u, 0x00000001u) != 0x00000002u;
  failures += ion_fp_add(0x80000000u, 0x80000000u) != 0x80000000u;
  failures += ion_fp_add(0x00000000u, 0x80000000u) != 0x00000000u;

  return failures;
}

#ifdef __cplusplus
}
#endif
