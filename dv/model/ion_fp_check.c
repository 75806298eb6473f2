/* Binary32 step checks */

#include <stdio.h>

unsigned int ion_fp_mul_bf16(unsigned int x16, unsigned int w16);
unsigned int ion_fp_add(unsigned int a, unsigned int b);
void ion_fp_kahan(unsigned int s, unsigned int c, unsigned int p, unsigned int *s_out,
                  unsigned int *c_out);
unsigned int ion_fp_max(unsigned int a, unsigned int b);
void ion_fp_node(unsigned int s1, unsigned int c1, unsigned int s2, unsigned int c2,
                 unsigned int *s, unsigned int *c);
void ion_fp_pass(unsigned int s, unsigned int c, unsigned int *s_out, unsigned int *c_out);
unsigned int ion_fp_final(unsigned int s, unsigned int c);
unsigned int ion_fp_to_bf16(unsigned int v);

#define ONE 0x3F800000u
#define TWO 0x40000000u
#define ULP24 0x33800000u
#define ULP23 0x34000000u
#define INF 0x7F800000u
#define NINF 0xFF800000u
#define NAN32 0x7FC00000u
#define MZERO 0x80000000u
#define MAXF 0x7F7FFFFFu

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

static void expect_pair(const char *name, unsigned int s, unsigned int c, unsigned int want_s,
                        unsigned int want_c)
{
  expect(name, s, want_s);
  expect(name, c, want_c);
}

int main(void)
{
  unsigned int s;
  unsigned int c;

  /* Check products */
  printf("checking mul\n");
  expect("mul 1*1", ion_fp_mul_bf16(0x3F80, 0x3F80), ONE);
  expect("mul 2*-3", ion_fp_mul_bf16(0x4000, 0xC040), 0xC0C00000u);
  expect("mul -0*1", ion_fp_mul_bf16(0x8000, 0x3F80), MZERO);
  expect("mul subnormal*1", ion_fp_mul_bf16(0x0001, 0x3F80), 0x00010000u);
  expect("mul inf*0", ion_fp_mul_bf16(0x7F80, 0x0000), NAN32);
  expect("mul snan*1", ion_fp_mul_bf16(0x7F81, 0x3F80), NAN32);
  expect("mul -nan*1", ion_fp_mul_bf16(0xFFC1, 0x3F80), NAN32);
  expect("mul overflow", ion_fp_mul_bf16(0x7F00, 0x4000), INF);
  expect("mul -overflow", ion_fp_mul_bf16(0xFF00, 0x4000), NINF);
  expect("mul to subnormal", ion_fp_mul_bf16(0x0080, 0x3F00), 0x00400000u);
  expect("mul subnormal tie", ion_fp_mul_bf16(0x00C0, 0x3400), 0x00000002u);

  /* Check sums, ties and zero signs */
  printf("checking add\n");
  expect("add 1+1", ion_fp_add(ONE, ONE), TWO);
  expect("add +0+-0", ion_fp_add(0, MZERO), 0);
  expect("add -0+-0", ion_fp_add(MZERO, MZERO), MZERO);
  expect("add 1+-1", ion_fp_add(ONE, 0xBF800000u), 0);
  expect("add tie down", ion_fp_add(ONE, ULP24), ONE);
  expect("add tie up", ion_fp_add(0x3F800001u, ULP24), 0x3F800002u);
  expect("add inf-inf", ion_fp_add(INF, NINF), NAN32);
  expect("add overflow", ion_fp_add(MAXF, MAXF), INF);
  expect("add nan", ion_fp_add(0xFFFFFFFFu, ONE), NAN32);
  expect("add subnormals", ion_fp_add(0x00000001u, 0x00000001u), 0x00000002u);

  /* Check Kahan steps */
  printf("checking kahan\n");
  ion_fp_kahan(ONE, 0, ULP24, &s, &c);
  expect_pair("kahan lost low bit", s, c, ONE, 0x33800000u);
  ion_fp_kahan(ONE, 0x33800000u, ULP24, &s, &c);
  expect_pair("kahan recovered bit", s, c, 0x3F800001u, 0);
  ion_fp_kahan(NAN32, 0, ONE, &s, &c);
  expect_pair("kahan nan sum", s, c, NAN32, 0);
  ion_fp_kahan(ONE, 0, 0x7F800001u, &s, &c);
  expect_pair("kahan nan product", s, c, NAN32, 0);
  ion_fp_kahan(INF, 0, NINF, &s, &c);
  expect_pair("kahan opposite infinities", s, c, NAN32, 0);
  ion_fp_kahan(INF, 0, ONE, &s, &c);
  expect_pair("kahan infinite sum", s, c, INF, 0);
  ion_fp_kahan(INF, 0, INF, &s, &c);
  expect_pair("kahan same infinities", s, c, INF, 0);
  ion_fp_kahan(ONE, 0x33000000u, NINF, &s, &c);
  expect_pair("kahan lone infinity", s, c, NINF, 0);
  ion_fp_kahan(MAXF, 0, MAXF, &s, &c);
  expect_pair("kahan overflow", s, c, INF, 0);
  ion_fp_kahan(MZERO, 0, MZERO, &s, &c);
  expect_pair("kahan -0+-0", s, c, 0, 0);
  ion_fp_kahan(MZERO, 0, 0, &s, &c);
  expect_pair("kahan -0++0", s, c, 0, 0);

  /* Check max */
  printf("checking max\n");
  expect("max +0,-0", ion_fp_max(0, MZERO), 0);
  expect("max -0,+0", ion_fp_max(MZERO, 0), 0);
  expect("max -0,-0", ion_fp_max(MZERO, MZERO), MZERO);
  expect("max 1,2", ion_fp_max(ONE, TWO), TWO);
  expect("max 2,1", ion_fp_max(TWO, ONE), TWO);
  expect("max -inf,-1", ion_fp_max(NINF, 0xBF800000u), 0xBF800000u);
  expect("max nan,1", ion_fp_max(0x7F800001u, ONE), NAN32);
  expect("max 1,nan", ion_fp_max(ONE, 0xFFC00000u), NAN32);
  expect("max inf,1", ion_fp_max(INF, ONE), INF);

  /* Check merge nodes */
  printf("checking node\n");
  ion_fp_node(ONE, 0, ULP24, 0, &s, &c);
  expect_pair("node error", s, c, ONE, ULP24);
  ion_fp_node(ULP24, 0, ONE, 0, &s, &c);
  expect_pair("node swapped", s, c, ONE, ULP24);
  ion_fp_node(ONE, ULP24, ULP24, ULP24, &s, &c);
  expect_pair("node sums compensations", s, c, ONE, 0x34400000u);
  ion_fp_node(0x40400000u, 0, 0xC0400000u, 0, &s, &c);
  expect_pair("node cancel", s, c, 0, 0);
  ion_fp_node(INF, 0, ONE, ULP24, &s, &c);
  expect_pair("node left infinity", s, c, INF, 0);
  ion_fp_node(ONE, ULP24, NINF, 0, &s, &c);
  expect_pair("node right infinity", s, c, NINF, 0);
  ion_fp_node(INF, 0, NINF, 0, &s, &c);
  expect_pair("node opposite infinities", s, c, NAN32, 0);
  ion_fp_node(NAN32, 0, ONE, 0, &s, &c);
  expect_pair("node nan", s, c, NAN32, 0);
  ion_fp_node(MAXF, 0, MAXF, 0, &s, &c);
  expect_pair("node overflow", s, c, INF, 0);
  ion_fp_node(MZERO, MZERO, MZERO, MZERO, &s, &c);
  expect_pair("node -0", s, c, MZERO, MZERO);

  /* Check pass-through and final addition */
  printf("checking pass and final\n");
  ion_fp_pass(MZERO, MZERO, &s, &c);
  expect_pair("pass -0", s, c, 0, 0);
  ion_fp_pass(ONE, ULP24, &s, &c);
  expect_pair("pass finite", s, c, ONE, ULP24);
  expect("final tie down", ion_fp_final(ONE, ULP24), ONE);
  expect("final tie up", ion_fp_final(0x3F800001u, ULP24), 0x3F800002u);
  expect("final inf", ion_fp_final(INF, 0), INF);

  /* Check bfloat16 rounding */
  printf("checking to_bf16\n");
  expect("bf16 exact", ion_fp_to_bf16(ONE), 0x3F80);
  expect("bf16 tie even down", ion_fp_to_bf16(0x3F808000u), 0x3F80);
  expect("bf16 tie even up", ion_fp_to_bf16(0x3F818000u), 0x3F82);
  expect("bf16 above tie", ion_fp_to_bf16(0x3F808001u), 0x3F81);
  expect("bf16 overflow", ion_fp_to_bf16(MAXF), 0x7F80);
  expect("bf16 -inf", ion_fp_to_bf16(NINF), 0xFF80);
  expect("bf16 nan", ion_fp_to_bf16(0x7F800001u), 0x7FC0);
  expect("bf16 -nan", ion_fp_to_bf16(0xFFFFFFFFu), 0x7FC0);
  expect("bf16 -0", ion_fp_to_bf16(MZERO), 0x8000);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
