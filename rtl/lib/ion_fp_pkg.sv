// Floating-point operand functions

package ion_fp_pkg;

  typedef logic [7:0] fp_exp_t;

  // Fields of a binary32 operand
  // A subnormal takes the exponent of the smallest normal, and its
  // significand has no hidden one.
  typedef struct packed {
    logic        sign;
    fp_exp_t     exp;
    logic [22:0] frac;
    fp_exp_t     exp_eff;
    logic [23:0] sig;
  } fp32_fields_t;

  // Fields of a bfloat16 operand, alike
  typedef struct packed {
    logic       sign;
    fp_exp_t    exp;
    logic [6:0] frac;
    fp_exp_t    exp_eff;
    logic [7:0] sig;
  } bf16_fields_t;

  // Unpack operands
  function automatic fp32_fields_t fp32_unpack(logic [31:0] value);
    fp32_fields_t fields;
    fields.sign    = value[31];
    fields.exp     = value[30:23];
    fields.frac    = value[22:0];
    fields.exp_eff = (fields.exp == '0) ? fp_exp_t'(1) : fields.exp;
    fields.sig     = {fields.exp != '0, fields.frac};
    return fields;
  endfunction

  function automatic bf16_fields_t bf16_unpack(logic [15:0] value);
    bf16_fields_t fields;
    fields.sign    = value[15];
    fields.exp     = value[14:7];
    fields.frac    = value[6:0];
    fields.exp_eff = (fields.exp == '0) ? fp_exp_t'(1) : fields.exp;
    fields.sig     = {fields.exp != '0, fields.frac};
    return fields;
  endfunction

  // Classify binary32 magnitudes
  function automatic logic is_nan(logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != '0);
  endfunction

  function automatic logic is_inf(logic [30:0] magnitude);
    return magnitude == 31'h7F80_0000;
  endfunction

  function automatic logic is_zero(logic [30:0] magnitude);
    return magnitude == '0;
  endfunction

  // Classify bfloat16 magnitudes
  function automatic logic bf16_is_nan(logic [14:0] magnitude);
    return (magnitude[14:7] == 8'hFF) && (magnitude[6:0] != '0);
  endfunction

  function automatic logic bf16_is_inf(logic [14:0] magnitude);
    return magnitude == 15'h7F80;
  endfunction

  function automatic logic bf16_is_zero(logic [14:0] magnitude);
    return magnitude == '0;
  endfunction

  // Compare magnitudes in a tree of halves
  // Written as a tree, because its callers place it beside an operand select
  // or a subtraction, and a compare left to synthesis came out as a ripple
  // chain. Narrower values are compared zero-extended.
  function automatic logic magnitude_above(logic [30:0] x, logic [30:0] y);
    logic [30:0] upper;
    logic [30:0] same;
    upper = x & ~y;
    same  = ~(x ^ y);
    for (int span = 1; span < 31; span = 2 * span) begin
      for (int low = 0; low + span < 31; low = low + 2 * span) begin
        upper[low] = upper[low+span] || (same[low+span] && upper[low]);
        same[low]  = same[low+span] && same[low];
      end
    end
    return upper[0];
  endfunction

endpackage
