// Binary32 steps over DPI

package ion_fp_dpi_pkg;

  // Product mul(wide(x), wide(w)), or canon(wide(x)) with w = 16'h3F80
  import "DPI-C" function int unsigned ion_fp_mul_bf16(input int unsigned x16,
                                                       input int unsigned w16);

  // Sum with canonical NaN
  import "DPI-C" function int unsigned ion_fp_add(input int unsigned a, input int unsigned b);

  // Kahan update of a partial
  import "DPI-C" function void ion_fp_kahan(input int unsigned s, input int unsigned c,
                                            input int unsigned p, output int unsigned s_out,
                                            output int unsigned c_out);

  // Kahan update of a partial by a Q8 weighted product (p_hi, p_lo)
  import "DPI-C" function void ion_fp_kahan_lo(input int unsigned s, input int unsigned c,
                                               input int unsigned p_hi, input int unsigned p_lo,
                                               output int unsigned s_out,
                                               output int unsigned c_out);

  // Q8 dequantization add(mul(scale, float(q)), bias)
  import "DPI-C" function int unsigned ion_fp_dequant(input int unsigned q,
                                                      input int unsigned scale,
                                                      input int unsigned bias);

  // Product mul(x, wide(w)) and its rounded remainder
  import "DPI-C" function void ion_fp_mul_split(input int unsigned x, input int unsigned w16,
                                                output int unsigned p_hi,
                                                output int unsigned p_lo);

  // Canonical NaN
  import "DPI-C" function int unsigned ion_fp_canon(input int unsigned x);

  // Max step and max node
  import "DPI-C" function int unsigned ion_fp_max(input int unsigned a, input int unsigned b);

  // Sum-mode node with both inputs present
  import "DPI-C" function void ion_fp_node(input int unsigned s1, input int unsigned c1,
                                           input int unsigned s2, input int unsigned c2,
                                           output int unsigned s, output int unsigned c);

  // Sum-mode node with one input absent
  import "DPI-C" function void ion_fp_pass(input int unsigned s, input int unsigned c,
                                           output int unsigned s_out, output int unsigned c_out);

  // Final addition of the root
  import "DPI-C" function int unsigned ion_fp_final(input int unsigned s, input int unsigned c);

  // Bfloat16 output rounding
  import "DPI-C" function int unsigned ion_fp_to_bf16(input int unsigned v);

endpackage
