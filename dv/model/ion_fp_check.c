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
void ion_fp_kahan_lo(unsigned int s, unsigned int c, unsigned int p_hi, unsigned int p_lo,
                     unsigned int *s_out, unsigned int *c_out);
unsigned int ion_fp_dequant(unsigned int q, unsigned int scale, unsigned int bias);
void ion_fp_mul_split(unsigned int x, unsigned int w16, unsigned int *p_hi, unsigned int *p_lo);
unsigned int ion_fp_canon(unsigned int x);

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

  /* Check Q8 dequantization */
  printf("checking dequant\n");
  expect("dequant folded-weight case", ion_fp_dequant(1, 0x3F800001u, 0xBF800000u), ULP23);
  expect("dequant code 255", ion_fp_dequant(255, 0x3C000000u, 0xC0000000u), 0xBC000000u);
  expect("dequant product tie", ion_fp_dequant(3, 0x3F800001u, 0), 0x40400002u);
  expect("dequant sum tie", ion_fp_dequant(1, ONE, ULP24), ONE);
  expect("dequant code 0, bias -0", ion_fp_dequant(0, ONE, MZERO), 0);
  expect("dequant -0 and -0", ion_fp_dequant(0, 0xBF800000u, MZERO), MZERO);
  expect("dequant subnormals", ion_fp_dequant(3, 0x00000001u, 0x80000001u), 0x00000002u);
  expect("dequant inf scale, code 0", ion_fp_dequant(0, INF, 0), NAN32);
  expect("dequant inf scale", ion_fp_dequant(2, INF, ONE), INF);
  expect("dequant inf scale, -inf bias", ion_fp_dequant(2, INF, NINF), NAN32);
  expect("dequant -inf bias", ion_fp_dequant(5, ONE, NINF), NINF);
  expect("dequant snan scale", ion_fp_dequant(1, 0x7FA00000u, 0), NAN32);
  expect("dequant nan bias", ion_fp_dequant(0, ONE, 0xFFC00001u), NAN32);
  expect("dequant product overflow", ion_fp_dequant(255, MAXF, 0), INF);
  expect("dequant sum overflow", ion_fp_dequant(3, 0x7E800000u, 0x7F000000u), INF);
  expect("dequant overflow then -max", ion_fp_dequant(255, MAXF, 0xFF7FFFFFu), INF);
  expect("canon nan", ion_fp_canon(0xFF800001u), NAN32);
  expect("canon -0", ion_fp_canon(MZERO), MZERO);
  expect("canon inf", ion_fp_canon(NINF), NINF);

  /* Check the split product p_hi, p_lo */
  printf("checking mul_split\n");
  ion_fp_mul_split(ULP23, 0x3F81, &s, &c);
  expect_pair("split exact w*x of the folded-weight case", s, c, 0x34010000u, 0);
  ion_fp_mul_split(0x3F800001u, 0x3F81, &s, &c);
  expect_pair("split positive p_lo", s, c, 0x3F810001u, 0x30800000u);
  ion_fp_mul_split(0x3F800003u, 0x3FFF, &s, &c);
  expect_pair("split negative p_lo", s, c, 0x3FFF0006u, 0xB1400000u);
  ion_fp_mul_split(0x7F000001u, 0x3F81, &s, &c);
  expect_pair("split large p_lo", s, c, 0x7F010001u, 0x70000000u);
  ion_fp_mul_split(0x05000001u, 0x3F81, &s, &c);
  expect_pair("split exact remainder at 2^-117", s, c, 0x05010001u, 0x00000004u);
  ion_fp_mul_split(0x03800001u, 0x3F81, &s, &c);
  expect_pair("split remainder 2^-150 ties to +0", s, c, 0x03810001u, 0);
  ion_fp_mul_split(0x83800001u, 0x3F81, &s, &c);
  expect_pair("split remainder -2^-150 ties to -0", s, c, 0x83810001u, MZERO);
  ion_fp_mul_split(0x014BDBA8u, 0x3FC5, &s, &c);
  expect_pair("split remainder 2.25 * 2^-150 rounds", s, c, 0x019CE008u, 0x00000001u);
  ion_fp_mul_split(0x00000003u, 0x3F00, &s, &c);
  expect_pair("split subnormal p_hi", s, c, 0x00000002u, MZERO);
  ion_fp_mul_split(0x80000001u, 0x3E80, &s, &c);
  expect_pair("split underflow to -0", s, c, MZERO, MZERO);
  ion_fp_mul_split(MZERO, 0x3F80, &s, &c);
  expect_pair("split exact -0", s, c, MZERO, 0);
  ion_fp_mul_split(MAXF, 0x4000, &s, &c);
  expect_pair("split overflow", s, c, INF, 0);
  ion_fp_mul_split(NAN32, 0x3F80, &s, &c);
  expect_pair("split nan", s, c, NAN32, 0);
  ion_fp_mul_split(INF, 0x0000, &s, &c);
  expect_pair("split inf*0", s, c, NAN32, 0);
  ion_fp_mul_split(INF, 0xBF80, &s, &c);
  expect_pair("split -inf", s, c, NINF, 0);
  ion_fp_mul_split(ONE, 0x7FC1, &s, &c);
  expect_pair("split nan weight", s, c, NAN32, 0);

  /* Check the Kahan step with p_lo */
  printf("checking kahan_lo\n");
  ion_fp_kahan_lo(ONE, 0, ULP24, 0x30800000u, &s, &c);
  expect_pair("kahan_lo adds p_lo", s, c, ONE, 0x33820000u);
  ion_fp_kahan_lo(ONE, 0x33800000u, ULP24, 0xB0800000u, &s, &c);
  expect_pair("kahan_lo recovered bit", s, c, 0x3F800001u, 0xB0800000u);
  ion_fp_kahan_lo(NAN32, 0, ONE, ULP24, &s, &c);
  expect_pair("kahan_lo nan sum", s, c, NAN32, 0);
  ion_fp_kahan_lo(INF, ULP24, ONE, ULP24, &s, &c);
  expect_pair("kahan_lo infinite sum ignores p_lo", s, c, INF, ULP24);
  ion_fp_kahan_lo(ONE, ULP24, NINF, 0, &s, &c);
  expect_pair("kahan_lo lone infinity", s, c, NINF, 0);
  ion_fp_kahan_lo(INF, 0, NINF, 0, &s, &c);
  expect_pair("kahan_lo opposite infinities", s, c, NAN32, 0);
  ion_fp_kahan_lo(MAXF, 0, MAXF, 0x73000000u, &s, &c);
  expect_pair("kahan_lo overflow ignores p_lo", s, c, INF, 0);

  /* Check the sign of zero through the fifth addition */
  printf("checking signs of zero\n");
  ion_fp_kahan(MZERO, MZERO, MZERO, &s, &c);
  expect_pair("kahan keeps a -0 compensation", s, c, MZERO, MZERO);
  ion_fp_kahan_lo(MZERO, MZERO, MZERO, 0, &s, &c);
  expect_pair("kahan_lo adding +0 clears a -0 compensation", s, c, MZERO, 0);
  ion_fp_kahan_lo(MZERO, MZERO, MZERO, MZERO, &s, &c);
  expect_pair("kahan_lo adding -0 keeps a -0 compensation", s, c, MZERO, MZERO);
  ion_fp_kahan_lo(ONE, 0, 0xBF800000u, MZERO, &s, &c);
  expect_pair("kahan_lo cancelling rows", s, c, 0, 0);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
