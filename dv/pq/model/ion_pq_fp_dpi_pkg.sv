// PQ binary32 steps over DPI

package ion_pq_fp_dpi_pkg;

  // Sum with canonical NaN
  import "DPI-C" function int unsigned ion_pq_add(input int unsigned a, input int unsigned b);

  // One rounding of the exact bfloat16 product
  import "DPI-C" function int unsigned ion_pq_mul(input int unsigned a16, input int unsigned b16);

  // One rounding of the exact value -2ab
  import "DPI-C" function int unsigned ion_pq_mul2(input int unsigned a16,
                                                   input int unsigned b16);

  // Element term, metric 0 inner product and 1 squared L2
  import "DPI-C" function int unsigned ion_pq_term(input int metric, input int unsigned q16,
                                                   input int unsigned c16);

  // Pairwise sum of the first n of 32 values
  import "DPI-C" function int unsigned ion_pq_pair(input int n, input int unsigned values[32]);

  // Lookup table entry of d elements
  import "DPI-C" function int unsigned ion_pq_lut_entry(input int metric, input int d,
                                                        input int unsigned q16[32],
                                                        input int unsigned c16[32]);

endpackage
