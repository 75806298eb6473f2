// Binary32 by bfloat16 multiplier with remainder

module ion_fp32_bf16_mul
  import ion_pkg::*;
  import ion_fp_pkg::*;
#(
    parameter type side_t = logic,
    parameter bit Remainder = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic  [31:0] a,
    input  logic  [15:0] b,
    input  side_t        in_side,
    output logic         out_valid,
    output logic  [31:0] prod,
    output logic  [31:0] rem,
    output side_t        out_side
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FracWidth = 23;
  localparam int unsigned SigWidth = FracWidth + 1;
  localparam int unsigned HalfFracWidth = 7;
  localparam int unsigned HalfSigWidth = HalfFracWidth + 1;
  localparam int unsigned ProductWidth = SigWidth + HalfSigWidth;
  // Product bits below the rounded significand
  localparam int unsigned LowWidth = ProductWidth - SigWidth;
  localparam int unsigned ZeroCountWidth = $clog2(SigWidth + 1);
  localparam int unsigned HalfZeroCountWidth = $clog2(HalfSigWidth + 1);
  localparam int unsigned ZeroSumWidth = $clog2(ProductWidth);
  // The first stage adds the low half of the two product rows
  localparam int unsigned SplitWidth = ProductWidth / 2;
  localparam int unsigned HighWidth = ProductWidth - SplitWidth;
  // Signed exponent range covers -179 to 381
  localparam int unsigned ExpCalcWidth = ExpWidth + 3;
  localparam int Bias = 127;

  // A subnormal product is the raw product scaled to units of 2^-149, which
  // is P * 2^(ea + eb - SubnormalOffset). Scales below -34 leave less than a
  // quarter unit and scales above 22 never give a subnormal, so the shift is
  // clamped there.
  localparam int SubnormalOffset = 135;
  localparam int SubnormalShiftMin = -34;
  localparam int SubnormalShiftMax = 22;
  localparam int unsigned ScaleWidth = 6;
  localparam int unsigned ScaleFraction = -SubnormalShiftMin;
  localparam int unsigned ScaleSpan = FracWidth + ScaleFraction;
  localparam int ScaleBase = SubnormalOffset + SubnormalShiftMin;
  localparam int ScaleMax = SubnormalShiftMax - SubnormalShiftMin;

  // The remainder is R * 2^(e - 158) for a product of biased exponent e and
  // a remainder count R of at most 128. Its biased exponent is e - 24 less
  // the leading zeros of R, and as a subnormal it is R * 2^(e - 9) in units
  // of 2^-149, formed by a left shift of e - 1 above eight fraction bits.
  localparam int RemExpOffset = 24;
  localparam int unsigned RemShiftWidth = 5;
  localparam int unsigned RemShiftMax = 2 ** RemShiftWidth - 1;
  localparam int unsigned RemSpan = LowWidth + FracWidth;
  localparam int unsigned RemZeroWidth = $clog2(LowWidth);

  localparam logic [ExpWidth-1:0] ExpMax = '1;
  localparam logic [31:0] CanonicalNan = Fp32CanonNan;

  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [FracWidth-1:0] frac_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [HalfSigWidth-1:0] half_sig_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [LowWidth-1:0] low_t;
  typedef logic [SplitWidth-1:0] split_t;
  typedef logic [HighWidth-1:0] high_t;
  typedef logic [ZeroCountWidth-1:0] zero_count_t;
  typedef logic [HalfZeroCountWidth-1:0] half_zero_count_t;
  typedef logic [ZeroSumWidth-1:0] zero_sum_t;
  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;
  typedef logic [ScaleWidth-1:0] scale_t;
  typedef logic [ScaleSpan-1:0] scaled_t;
  typedef logic [RemShiftWidth-1:0] rem_shift_t;
  typedef logic [RemSpan-1:0] rem_span_t;
  typedef logic [RemZeroWidth-1:0] rem_zero_t;

  // Partial products reduced to two high rows and a low sum
  typedef struct packed {
    logic      is_nan;
    logic      is_inf;
    logic      is_zero;
    logic      sign;
    high_t     sum_high;
    high_t     carry_high;
    logic      split_carry;
    split_t    low_sum;
    zero_sum_t zeros;
    exp_calc_t exp_sum;
    scale_t    scale;
  } row_stage_t;

  // Whole product, the place of its leading one and the exponent choices
  typedef struct packed {
    logic             is_nan;
    logic             is_inf;
    logic             is_zero;
    logic             sign;
    product_t         product;
    logic             carry;
    zero_sum_t        zeros;
    scale_t           scale;
    exp_t [2:0]       exp_choice;
    logic [2:0]       over_choice;
    logic [1:0]       under_choice;
    exp_calc_t [1:0]  rem_exp_choice;
    rem_shift_t [1:0] rem_shift_choice;
  } sum_stage_t;

  // Normalized product and its rounding decisions
  typedef struct packed {
    logic       is_nan;
    logic       is_inf;
    logic       is_zero;
    logic       sign;
    sig_t       upper;
    logic       upper_ones;
    logic       round_up;
    exp_t       result_exp;
    exp_t       result_exp_up;
    logic       overflow;
    logic       overflow_up;
    logic       underflow;
    frac_t      scaled_frac;
    logic       sub_round_up;
    logic       sub_inexact;
    low_t       rem_count;
    rem_zero_t  rem_zeros;
    exp_calc_t  rem_exponent;
    rem_shift_t rem_shift;
  } norm_stage_t;

  // Sum and carry of three rows
  typedef struct packed {
    product_t sum;
    product_t carry;
  } compressed_t;

  function automatic compressed_t compress(product_t x, product_t y, product_t z);
    compressed_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  function automatic zero_count_t leading_zeros(sig_t sig);
    zero_count_t count;
    count = zero_count_t'(SigWidth);
    for (int bit_index = 0; bit_index < SigWidth; bit_index++) begin
      if (sig[bit_index]) begin
        count = zero_count_t'(SigWidth - 1 - bit_index);
      end
    end
    return count;
  endfunction

  function automatic half_zero_count_t half_leading_zeros(half_sig_t sig);
    half_zero_count_t count;
    count = half_zero_count_t'(HalfSigWidth);
    for (int bit_index = 0; bit_index < HalfSigWidth; bit_index++) begin
      if (sig[bit_index]) begin
        count = half_zero_count_t'(HalfSigWidth - 1 - bit_index);
      end
    end
    return count;
  endfunction

  function automatic rem_shift_t clamp_rem_shift(exp_calc_t value);
    if (value < exp_calc_t'(0)) begin
      return '0;
    end else if (value > exp_calc_t'(RemShiftMax)) begin
      return rem_shift_t'(RemShiftMax);
    end
    return value[RemShiftWidth-1:0];
  endfunction

  // Add two half rows and a carry
  // The carries are formed by a parallel prefix, in log depth rather than as
  // the ripple chain that a plain add maps to.
  function automatic logic [HighWidth:0] prefix_add(high_t x, high_t y, logic carry_in);
    high_t generate_bits;
    high_t propagate_bits;
    high_t group_generate;
    high_t group_propagate;
    generate_bits = x & y;
    propagate_bits = x ^ y;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    group_generate[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < HighWidth; span = span * 2) begin
      for (int bit_index = HighWidth - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return {
      group_generate[HighWidth-1], propagate_bits ^ {group_generate[HighWidth-2:0], carry_in}
    };
  endfunction

  // Add one bit to a significand
  // The carries are a prefix AND of the low bits, formed in log depth rather
  // than as the ripple chain that a plain add of one maps to.
  function automatic logic [SigWidth:0] increment(sig_t value, logic enable);
    sig_t run;
    run = value;
    for (int span = 1; span < SigWidth; span = span * 2) begin
      for (int bit_index = SigWidth - 1; bit_index >= span; bit_index--) begin
        run[bit_index] = run[bit_index] & run[bit_index-span];
      end
    end
    return {1'b0, value} ^ ({run, 1'b1} & {(SigWidth + 1) {enable}});
  endfunction

  // Unpack operands
  fp32_fields_t a_op;
  bf16_fields_t b_op;

  assign a_op = fp32_unpack(a);
  assign b_op = bf16_unpack(b);

  // Classify specials
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;

  assign a_nan  = is_nan({a_op.exp, a_op.frac});
  assign b_nan  = bf16_is_nan({b_op.exp, b_op.frac});
  assign a_inf  = is_inf({a_op.exp, a_op.frac});
  assign b_inf  = bf16_is_inf({b_op.exp, b_op.frac});
  assign a_zero = is_zero({a_op.exp, a_op.frac});
  assign b_zero = bf16_is_zero({b_op.exp, b_op.frac});

  // Count leading zeros of subnormal significands
  zero_count_t      a_zeros;
  half_zero_count_t b_zeros;

  assign a_zeros = leading_zeros(a_op.sig);
  assign b_zeros = half_leading_zeros(b_op.sig);

  // Form exponents beside the multiply
  // The product's exponent is finished in the next stage, beside the add.
  zero_sum_t zeros_sum;
  exp_calc_t exp_sum;
  exp_calc_t scale_raw;
  scale_t    scale;

  assign zeros_sum = zero_sum_t'(a_zeros) + zero_sum_t'(b_zeros);
  assign exp_sum   = exp_calc_t'(a_op.exp_eff) + exp_calc_t'(b_op.exp_eff);
  assign scale_raw = exp_sum - exp_calc_t'(ScaleBase);

  always_comb begin
    if (scale_raw < exp_calc_t'(0)) begin
      scale = '0;
    end else if (scale_raw > exp_calc_t'(ScaleMax)) begin
      scale = scale_t'(ScaleMax);
    end else begin
      scale = scale_raw[ScaleWidth-1:0];
    end
  end

  // Form one partial product for each bit of the bf16 significand
  product_t partial[HalfSigWidth];

  for (genvar row = 0; row < HalfSigWidth; row++) begin : gen_partial
    assign partial[row] = b_op.sig[row] ? (product_t'(a_op.sig) << row) : '0;
  end

  // Reduce the eight partial products to two rows
  // The carry-propagate add is left to the next stage. Every row is taken
  // modulo 2^32, which holds the whole product.
  compressed_t level1 [2];
  compressed_t level2 [2];
  compressed_t level3;
  compressed_t level4;

  assign level1[0] = compress(partial[0], partial[1], partial[2]);
  assign level1[1] = compress(partial[3], partial[4], partial[5]);
  assign level2[0] = compress(level1[0].sum, level1[0].carry, level1[1].sum);
  assign level2[1] = compress(level1[1].carry, partial[6], partial[7]);
  assign level3    = compress(level2[0].sum, level2[0].carry, level2[1].sum);
  assign level4    = compress(level3.sum, level3.carry, level2[1].carry);

  // Add the low half of the two rows
  // Its low bits settle early in the reduction, and the carry into the high
  // half is kept for the next stage.
  product_t                sum_row;
  product_t                carry_row;
  logic     [SplitWidth:0] low_total;

  assign sum_row   = level4.sum;
  assign carry_row = level4.carry;
  assign low_total = prefix_add(sum_row[SplitWidth-1:0], carry_row[SplitWidth-1:0], 1'b0);

  // Collect the first stage
  row_stage_t row_next;

  always_comb begin
    row_next.is_nan      = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    row_next.is_inf      = a_inf || b_inf;
    row_next.is_zero     = a_zero || b_zero;
    row_next.sign        = a_op.sign ^ b_op.sign;
    row_next.sum_high    = sum_row[ProductWidth-1-:HighWidth];
    row_next.carry_high  = carry_row[ProductWidth-1-:HighWidth];
    row_next.split_carry = low_total[SplitWidth];
    row_next.low_sum     = low_total[SplitWidth-1:0];
    row_next.zeros       = zeros_sum;
    row_next.exp_sum     = exp_sum;
    row_next.scale       = scale;
  end

  // Register the partial product rows
  logic       row_valid;
  row_stage_t row_q;
  side_t      row_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_q    <= row_next;
    row_side <= in_side;
  end

  // Finish the add of the two rows
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [HighWidth:0] high_total;
  /* verilator lint_on UNUSEDSIGNAL */
  product_t               product;

  assign high_total = prefix_add(row_q.sum_high, row_q.carry_high, row_q.split_carry);
  assign product    = {high_total[HighWidth-1:0], row_q.low_sum};

  // Find the place of the leading one
  // Shifted left by the operands' leading zeros, the product has its leading
  // one at the top bit or the bit below, so one bit of it decides.
  zero_sum_t lead_index;
  logic      carry;

  assign lead_index = zero_sum_t'(ProductWidth - 1) - row_q.zeros;
  assign carry      = product[lead_index];

  // Form the exponents for either place of the leading one
  // Each result is formed for both places, and for a rounding carry, so that
  // the later stages only select. The bias and offsets are folded into
  // constants, so that each result is one subtraction or one comparison from
  // the exponent sum.
  exp_calc_t  exp_base;
  exp_t       exp_candidate      [3];
  exp_calc_t  rem_exp_candidate  [2];
  logic       under_candidate    [2];
  logic       over_candidate     [3];
  rem_shift_t rem_shift_candidate[2];

  assign exp_base = row_q.exp_sum - exp_calc_t'(row_q.zeros);

  for (genvar step = 0; step < 3; step++) begin : gen_exp_candidate
    assign exp_candidate[step]  = exp_t'(exp_base - exp_calc_t'(Bias - step));
    assign over_candidate[step] = (exp_base >= exp_calc_t'(int'(ExpMax) + Bias - step));
  end

  for (genvar step = 0; step < 2; step++) begin : gen_carry_candidate
    assign under_candidate[step] = (exp_base <= exp_calc_t'(Bias - step));
    assign rem_exp_candidate[step] = exp_base - exp_calc_t'(Bias + RemExpOffset - step);
    assign rem_shift_candidate[step] = clamp_rem_shift(exp_base - exp_calc_t'(Bias + 1 - step));
  end

  // Collect the second stage
  sum_stage_t sum_next;

  always_comb begin
    sum_next.is_nan  = row_q.is_nan;
    sum_next.is_inf  = row_q.is_inf;
    sum_next.is_zero = row_q.is_zero;
    sum_next.sign    = row_q.sign;
    sum_next.product = product;
    sum_next.carry   = carry;
    sum_next.zeros   = row_q.zeros;
    sum_next.scale   = row_q.scale;
    for (int step = 0; step < 3; step++) begin
      sum_next.exp_choice[step]  = exp_candidate[step];
      sum_next.over_choice[step] = over_candidate[step];
    end
    for (int step = 0; step < 2; step++) begin
      sum_next.under_choice[step]     = under_candidate[step];
      sum_next.rem_exp_choice[step]   = rem_exp_candidate[step];
      sum_next.rem_shift_choice[step] = rem_shift_candidate[step];
    end
  end

  // Register the whole product
  logic       sum_valid;
  sum_stage_t sum_q;
  side_t      sum_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_q    <= sum_next;
    sum_side <= row_side;
  end

  // Normalize the exact product so that its leading one is the top bit
  product_t shifted;
  product_t normalized;

  assign shifted    = sum_q.product << sum_q.zeros;
  assign normalized = sum_q.carry ? shifted : {shifted[ProductWidth-2:0], 1'b0};

  // Decide the rounding of a normal product
  sig_t upper;
  low_t low;
  logic round_up;

  assign upper    = normalized[ProductWidth-1-:SigWidth];
  assign low      = normalized[LowWidth-1:0];
  assign round_up = low[LowWidth-1] && ((|low[LowWidth-2:0]) || upper[0]);

  // Scale a subnormal product and decide its rounding
  scaled_t scaled;
  frac_t   scaled_frac;
  logic    sub_round_bit;
  logic    sub_sticky_bit;

  assign scaled         = scaled_t'(sum_q.product) << sum_q.scale;
  assign scaled_frac    = scaled[ScaleFraction+:FracWidth];
  assign sub_round_bit  = scaled[ScaleFraction-1];
  assign sub_sticky_bit = |scaled[ScaleFraction-2:0];

  // Count the product bits that rounding dropped or added
  // Rounding up adds 256 - low units, at most 128, so the count fits the
  // width of the low bits.
  low_t      count_down;
  low_t      count_up;
  rem_zero_t zeros_down;
  rem_zero_t zeros_up;

  assign count_down = low;
  assign count_up   = -low;

  // Count leading zeros of both counts, for the rounding to select
  // A remainder count of 128 is the only one with its top bit set.
  always_comb begin
    zeros_down = rem_zero_t'(LowWidth - 1);
    zeros_up   = rem_zero_t'(LowWidth - 1);
    for (int bit_index = 0; bit_index < LowWidth; bit_index++) begin
      if (count_down[bit_index]) begin
        zeros_down = rem_zero_t'(LowWidth - 1 - bit_index);
      end
      if (count_up[bit_index]) begin
        zeros_up = rem_zero_t'(LowWidth - 1 - bit_index);
      end
    end
  end

  // Collect the third stage
  norm_stage_t norm_next;

  always_comb begin
    norm_next.is_nan        = sum_q.is_nan;
    norm_next.is_inf        = sum_q.is_inf;
    norm_next.is_zero       = sum_q.is_zero;
    norm_next.sign          = sum_q.sign;
    norm_next.upper         = upper;
    norm_next.upper_ones    = &upper;
    norm_next.round_up      = round_up;
    norm_next.result_exp    = sum_q.carry ? sum_q.exp_choice[1] : sum_q.exp_choice[0];
    norm_next.result_exp_up = sum_q.carry ? sum_q.exp_choice[2] : sum_q.exp_choice[1];
    norm_next.overflow      = sum_q.carry ? sum_q.over_choice[1] : sum_q.over_choice[0];
    norm_next.overflow_up   = sum_q.carry ? sum_q.over_choice[2] : sum_q.over_choice[1];
    norm_next.underflow     = sum_q.under_choice[sum_q.carry];
    norm_next.scaled_frac   = scaled_frac;
    norm_next.sub_round_up  = sub_round_bit && (sub_sticky_bit || scaled_frac[0]);
    norm_next.sub_inexact   = sub_round_bit || sub_sticky_bit;
    norm_next.rem_count     = round_up ? count_up : count_down;
    norm_next.rem_zeros     = round_up ? zeros_up : zeros_down;
    norm_next.rem_exponent  = sum_q.rem_exp_choice[sum_q.carry];
    norm_next.rem_shift     = sum_q.rem_shift_choice[sum_q.carry];
  end

  // Register the normalized product
  // A multiplier built without the remainder leaves its fields unread
  logic        norm_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  norm_stage_t norm_q;
  /* verilator lint_on UNUSEDSIGNAL */
  side_t       norm_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    norm_q    <= norm_next;
    norm_side <= sum_side;
  end

  // Round a normal product
  // A carry out of the increment leaves a zero fraction one binade up. It is
  // taken from the all-ones significand, which the third stage registers, so
  // that the exponent, overflow and remainder do not wait for the increment.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [SigWidth:0] upper_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               round_carry;
  exp_t               normal_exp;
  frac_t              normal_frac;
  logic               overflow;

  assign upper_next  = increment(norm_q.upper, norm_q.round_up);
  assign round_carry = norm_q.round_up && norm_q.upper_ones;
  assign normal_exp  = round_carry ? norm_q.result_exp_up : norm_q.result_exp;
  assign normal_frac = upper_next[FracWidth-1:0];
  assign overflow    = round_carry ? norm_q.overflow_up : norm_q.overflow;

  // Round a subnormal product
  // The sum of the rounded fraction and its increment may carry into bit 23,
  // which is then the exponent's low bit of the smallest normal.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SigWidth:0] subnormal_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FracWidth:0] subnormal_value;

  assign subnormal_sum   = increment({1'b0, norm_q.scaled_frac}, norm_q.sub_round_up);
  assign subnormal_value = subnormal_sum[FracWidth:0];

  // Select the product
  logic [31:0] result;

  always_comb begin
    if (norm_q.is_nan) begin
      result = CanonicalNan;
    end else if (norm_q.is_inf) begin
      result = {norm_q.sign, ExpMax, frac_t'(0)};
    end else if (norm_q.is_zero) begin
      result = {norm_q.sign, 31'd0};
    end else if (norm_q.underflow) begin
      result = {norm_q.sign, 7'd0, subnormal_value};
    end else if (overflow) begin
      result = {norm_q.sign, ExpMax, frac_t'(0)};
    end else begin
      result = {norm_q.sign, normal_exp, normal_frac};
    end
  end

  // Register the product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    prod     <= result;
    out_side <= norm_side;
  end

  // Remainder of the rounded product
  if (Remainder) begin : gen_remainder
    low_t      count;
    logic      rem_sign;
    rem_zero_t count_zeros;

    assign count       = norm_q.rem_count;
    assign count_zeros = norm_q.rem_zeros;
    assign rem_sign    = norm_q.sign ^ norm_q.round_up;

    // Normalize a normal remainder
    // The leading one of the normalized count is implied.
    exp_t rem_exp;
    logic rem_underflow;
    /* verilator lint_off UNUSEDSIGNAL */
    low_t count_normalized;
    /* verilator lint_on UNUSEDSIGNAL */

    assign count_normalized = count << count_zeros;
    assign rem_exp = norm_q.rem_exponent[ExpWidth-1:0] - exp_t'(count_zeros);
    assign rem_underflow = (norm_q.rem_exponent <= exp_calc_t'(count_zeros));

    // Scale and round a subnormal remainder
    // Rounding happens only where the shift is below eight, so the count was
    // moved right and the rounded value stays within the low eight bits.
    rem_span_t rem_scaled;
    frac_t     rem_frac;
    logic      rem_round_bit;
    logic      rem_sticky_bit;
    logic      rem_round_up;
    low_t      rem_low_sum;
    frac_t     rem_subnormal;

    assign rem_scaled = rem_span_t'(count) << norm_q.rem_shift;
    assign rem_frac = rem_scaled[LowWidth+:FracWidth];
    assign rem_round_bit = rem_scaled[LowWidth-1];
    assign rem_sticky_bit = |rem_scaled[LowWidth-2:0];
    assign rem_round_up = rem_round_bit && (rem_sticky_bit || rem_frac[0]);
    assign rem_low_sum = rem_frac[LowWidth-1:0] + low_t'(rem_round_up);
    assign rem_subnormal = {rem_frac[FracWidth-1:LowWidth], rem_low_sum};

    // Select the remainder
    logic [31:0] remainder;

    // An exact product has a zero count and a +0 remainder. A subnormal
    // product is within 2^-150 of the exact one, so its remainder rounds to
    // a zero that keeps the sign of the dropped part.
    always_comb begin
      if (norm_q.is_nan || norm_q.is_inf || norm_q.is_zero) begin
        remainder = '0;
      end else if (norm_q.underflow) begin
        remainder = {norm_q.sub_inexact && (norm_q.sign ^ norm_q.sub_round_up), 31'd0};
      end else if (overflow || (count == '0)) begin
        remainder = '0;
      end else if (rem_underflow) begin
        remainder = {rem_sign, exp_t'(0), rem_subnormal};
      end else begin
        remainder = {
          rem_sign, rem_exp, count_normalized[LowWidth-2:0], (FracWidth - LowWidth + 1)'(0)
        };
      end
    end

    always_ff @(posedge clk) begin
      rem <= remainder;
    end
  end else begin : gen_no_remainder
    assign rem = '0;
  end

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count the edges since reset, up to the latency. A reset of any length
  // inside the window clears the pipeline, so every edge of it must count.
  localparam int unsigned Latency = WideMulLatency;
  localparam int unsigned RunWidth = $clog2(Latency + 1);

  logic [RunWidth-1:0] run_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles <= '0;
    end else if (run_cycles != RunWidth'(Latency)) begin
      run_cycles <= run_cycles + RunWidth'(1);
    end
  end

  logic valid_expected;
  logic inputs_known;

  assign valid_expected = $past(in_valid, Latency) && (run_cycles == RunWidth'(Latency));
  assign inputs_known   = $past(!$isunknown({a, b}), Latency);

  ion_out_valid_known :
  assert property (!$isunknown(out_valid));

  ion_valid_latency :
  assert property (out_valid == valid_expected);

  ion_prod_known :
  assert property (out_valid && inputs_known |-> !$isunknown({prod, rem}));

  ion_nan_canonical :
  assert property (out_valid && (prod[30:23] == ExpMax) && (prod[22:0] != '0) |-> prod == CanonicalNan);

  // A remainder is at most half a unit of the product's last place
  ion_rem_below_half_unit :
  assert property (out_valid && inputs_known && (prod[30:23] > exp_t'(24)) && (prod[30:23] != ExpMax)
      && (rem[30:0] != '0) |-> rem[30:23] <= prod[30:23] - exp_t'(24));

  ion_rem_finite_product :
  assert property (out_valid && (prod[30:23] == ExpMax) |-> rem == '0);

  ion_subnormal_round_within_frac :
  assert property (sum_valid && !$isunknown(
      sum_q
  ) && norm_next.underflow && !sum_q.is_zero |-> sum_q.scale <= scale_t'(ScaleMax));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
