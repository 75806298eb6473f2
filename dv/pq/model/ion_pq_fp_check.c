/* PQ binary32 step checks */

#include <stdio.h>

unsigned int ion_pq_add(unsigned int a, unsigned int b);
unsigned int ion_pq_mul(unsigned int a16, unsigned int b16);
unsigned int ion_pq_mul2(unsigned int a16, unsigned int b16);
unsigned int ion_pq_term(int metric, unsigned int q16, unsigned int c16);
unsigned int ion_pq_pair(int n, const unsigned int *values);
unsigned int ion_pq_lut_entry(int metric, int d, const unsigned int *q16,
                              const unsigned int *c16);

#define NAN32 0x7FC00000u
#define INF 0x7F800000u
#define NINF 0xFF800000u
#define MZERO 0x80000000u
#define ONE 0x3F800000u

static int passed;
static int failed;

static void expect(const char *name, unsigned int got, unsigned int want)
{
  if (got == want) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got 0x%08X, expected 0x%08X\n", name, got, want);
  }
}

int main(void)
{
  unsigned int v[32];
  unsigned int q[32];
  unsigned int c[32];
  int i;

  /* Check products in the normal range */
  printf("checking products in the normal range\n");
  expect("mul 1*1", ion_pq_mul(0x3F80, 0x3F80), ONE);
  expect("mul 3*-5", ion_pq_mul(0x4040, 0xC0A0), 0xC1700000u);
  expect("mul2 3*-5", ion_pq_mul2(0x4040, 0xC0A0), 0x41F00000u);
  expect("mul 2^64*2^63", ion_pq_mul(0x5F80, 0x5F00), 0x7F000000u);

  /* Check products below the normal range, where one rounding matters */
  printf("checking products below the normal range\n");
  expect("mul 1.5*2^-75 * 2^-74", ion_pq_mul(0x1A40, 0x1A80), 0x00000002u);
  expect("mul2 1.5*2^-75 * 2^-74", ion_pq_mul2(0x1A40, 0x1A80), 0x80000003u);
  expect("-2 * rounded product differs", ion_pq_mul2(0x1A40, 0x1A80) != 0x80000004u, 1);
  expect("term ip 1.5*2^-75, 2^-74", ion_pq_term(0, 0x1A40, 0x1A80), 0x00000002u);
  expect("term l2 1.5*2^-75, 2^-74", ion_pq_term(1, 0x1A40, 0x1A80), 0x80000001u);
  expect("mul tie down 1.25*2^-75 * 2^-73", ion_pq_mul(0x1A20, 0x1B00), 0x00000002u);
  expect("mul2 1.25*2^-75 * 2^-73", ion_pq_mul2(0x1A20, 0x1B00), 0x80000005u);
  expect("mul round down", ion_pq_mul(0x3581, 0x0080), 0x00000008u);
  expect("mul2 round down", ion_pq_mul2(0x3581, 0x0080), 0x80000010u);
  expect("mul round up 1.75*2^-149", ion_pq_mul(0x3460, 0x0080), 0x00000002u);
  expect("mul subnormal input", ion_pq_mul(0x0001, 0x3F80), 0x00010000u);
  expect("mul underflow to +0", ion_pq_mul(0x0001, 0x0001), 0x00000000u);
  expect("mul2 underflow to -0", ion_pq_mul2(0x0001, 0x0001), MZERO);

  /* Check products past the normal range */
  printf("checking overflow\n");
  expect("mul 2^64*2^64", ion_pq_mul(0x5F80, 0x5F80), INF);
  expect("mul2 2^64*2^64", ion_pq_mul2(0x5F80, 0x5F80), NINF);
  expect("term ip 2^64, 2^64", ion_pq_term(0, 0x5F80, 0x5F80), INF);
  expect("term l2 2^64, 2^64", ion_pq_term(1, 0x5F80, 0x5F80), NAN32);
  expect("mul2 2^64*2^63", ion_pq_mul2(0x5F80, 0x5F00), NINF);
  expect("mul max*1", ion_pq_mul(0x7F7F, 0x3F80), 0x7F7F0000u);
  expect("mul2 max*1", ion_pq_mul2(0x7F7F, 0x3F80), NINF);

  /* Check NaN, infinities and zeros */
  printf("checking NaN, infinities and zeros\n");
  expect("mul qNaN", ion_pq_mul(0x7FC1, 0x3F80), NAN32);
  expect("mul negative NaN", ion_pq_mul(0xFFC0, 0x3F80), NAN32);
  expect("mul sNaN*0", ion_pq_mul(0x7F81, 0x0000), NAN32);
  expect("mul2 NaN", ion_pq_mul2(0x3F80, 0xFFC0), NAN32);
  expect("mul inf*0", ion_pq_mul(0x7F80, 0x0000), NAN32);
  expect("mul -inf*-0", ion_pq_mul(0xFF80, 0x8000), NAN32);
  expect("mul2 inf*0", ion_pq_mul2(0x7F80, 0x0000), NAN32);
  expect("mul inf*2", ion_pq_mul(0x7F80, 0x4000), INF);
  expect("mul inf*-2", ion_pq_mul(0x7F80, 0xC000), NINF);
  expect("mul2 inf*2", ion_pq_mul2(0x7F80, 0x4000), NINF);
  expect("term l2 q=1 c=inf", ion_pq_term(1, 0x3F80, 0x7F80), NAN32);
  expect("term l2 q=inf c=1", ion_pq_term(1, 0x7F80, 0x3F80), NINF);
  expect("mul +0*-1", ion_pq_mul(0x0000, 0xBF80), MZERO);
  expect("mul -0*-1", ion_pq_mul(0x8000, 0xBF80), 0x00000000u);
  expect("mul2 +0*1", ion_pq_mul2(0x0000, 0x3F80), MZERO);
  expect("mul2 -0*1", ion_pq_mul2(0x8000, 0x3F80), 0x00000000u);
  expect("term ip -0", ion_pq_term(0, 0x8000, 0x3F80), MZERO);
  expect("term l2 0,0", ion_pq_term(1, 0x0000, 0x0000), 0x00000000u);
  expect("term l2 1,-0", ion_pq_term(1, 0x3F80, 0x8000), 0x00000000u);

  /* Check sums */
  printf("checking add\n");
  expect("add -0+-0", ion_pq_add(MZERO, MZERO), MZERO);
  expect("add -0++0", ion_pq_add(MZERO, 0), 0);
  expect("add 1+-1", ion_pq_add(ONE, 0xBF800000u), 0);
  expect("add inf+-inf", ion_pq_add(INF, NINF), NAN32);
  expect("add inf+1", ion_pq_add(INF, ONE), INF);
  expect("add NaN+1", ion_pq_add(0xFFC00001u, ONE), NAN32);
  expect("add max+max", ion_pq_add(0x7F7FFFFFu, 0x7F7FFFFFu), INF);
  expect("add tie to even down", ion_pq_add(ONE, 0x33800000u), ONE);
  expect("add tie to even up", ion_pq_add(0x3F800001u, 0x33800000u), 0x3F800002u);
  expect("add subnormals", ion_pq_add(1, 1), 2);
  expect("add to subnormal", ion_pq_add(0x00800000u, 0x80000001u), 0x007FFFFFu);

  /* Check the pairwise tree against sums in another order */
  printf("checking pairwise trees\n");
  v[0] = 0x4B800000u;
  v[1] = ONE;
  v[2] = ONE;
  v[3] = 0xCB800000u;
  expect("pair 4", ion_pq_pair(4, v), ONE);
  v[4] = ONE;
  v[5] = 0;
  v[6] = 0;
  v[7] = 0;
  expect("pair 8", ion_pq_pair(8, v), 0x40000000u);
  expect("pair 1", ion_pq_pair(1, v), 0x4B800000u);
  v[0] = MZERO;
  v[1] = MZERO;
  expect("pair -0,-0", ion_pq_pair(2, v), MZERO);
  v[1] = 0;
  expect("pair -0,+0", ion_pq_pair(2, v), 0);
  for (i = 0; i < 32; i++) v[i] = MZERO;
  expect("pair 32 of -0", ion_pq_pair(32, v), MZERO);
  for (i = 0; i < 32; i++) v[i] = (unsigned int)(i + 1) << 23 | 0x3F000000u;
  v[31] = INF;
  v[16] = NINF;
  expect("pair 32 with both infinities", ion_pq_pair(32, v), NAN32);
  for (i = 0; i < 32; i++) v[i] = 0x4B800000u;
  v[0] = ONE;
  expect("pair 32 small first", ion_pq_pair(32, v), 0x4DF80000u);

  /* Check whole entries */
  printf("checking lookup table entries\n");
  q[0] = 0x3F80;
  q[1] = 0x4000;
  c[0] = 0x4040;
  c[1] = 0xC0A0;
  expect("entry ip d=2", ion_pq_lut_entry(0, 2, q, c), 0xC0E00000u);
  expect("entry l2 d=2", ion_pq_lut_entry(1, 2, q, c), 0x42400000u);
  for (i = 0; i < 32; i++) {
    q[i] = 0x3F80;
    c[i] = 0x3F80;
  }
  expect("entry ip d=32 of ones", ion_pq_lut_entry(0, 32, q, c), 0x42000000u);
  expect("entry l2 d=32 of ones", ion_pq_lut_entry(1, 32, q, c), 0xC2000000u);

  printf("%d checks, %d errors\n", passed + failed, failed);
  return failed != 0;
}
