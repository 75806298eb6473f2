/* Dequantization steps of the testbench model */

#include <float.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
#define TB_STATIC_ASSERT static_assert
extern "C" {
#else
#define TB_STATIC_ASSERT _Static_assert
#endif

/* Every operation must round to binary32, so x87 extended evaluation is refused */
TB_STATIC_ASSERT(FLT_EVAL_METHOD == 0, "float arithmetic must be evaluated in binary32");

#define CANON_NAN 0x7FC00000u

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

static uint32_t canon(uint32_t v)
{
  return ((v & 0x7F800000u) == 0x7F800000u && (v & 0x007FFFFFu) != 0) ? CANON_NAN : v;
}

/* x = add(mul(scale, float(q)), bias), each step rounded on its own. The
   volatile stores keep the compiler from fusing the two steps. */
unsigned int tb_dequant_value(unsigned int scale, unsigned int code, unsigned int bias)
{
  volatile float product = as_float(scale) * (float)(code & 0xFFu);
  volatile float sum = product + as_float(bias);
  return canon(as_bits(sum));
}

#ifdef __cplusplus
}
#endif
