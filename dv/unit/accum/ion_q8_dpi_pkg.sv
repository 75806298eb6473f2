// Binary32 steps of Q8 rows over DPI

package ion_q8_dpi_pkg;

  // Product mul(x, wide(w)) of a binary32 value and a bf16 weight
  import "DPI-C" function int unsigned ion_q8_product(
    input int unsigned x,
    input int unsigned w16
  );

  // Remainder of that product, +0 where the product or x is not finite
  import "DPI-C" function int unsigned ion_q8_remainder(
    input int unsigned x,
    input int unsigned w16
  );

  // Kahan update of a partial by a Q8 weighted row
  import "DPI-C" function void ion_q8_kahan(
    input  int unsigned s,
    input  int unsigned c,
    input  int unsigned p_hi,
    input  int unsigned p_lo,
    output int unsigned s_out,
    output int unsigned c_out
  );

endpackage
