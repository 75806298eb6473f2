// Binary32 by bfloat16 multiplier with remainder

module ion_fp32_bf16_mul
  import ion_pkg::*;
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
  typedef logic [HalfFracWidth-1:0] half_frac_t;
  typedef logic [HalfSigWidth-1:0] half_sig_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [LowWidth-1:0] low_t;
  typedef logic [ZeroCountWidth-1:0] zero_count_t;
  typedef logic [HalfZeroCountWidth-1:0] half_zero_count_t;
  typedef logic [ZeroSumWidth-1:0] zero_sum_t;
  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;
  typedef logic [ScaleWidth-1:0] scale_t;
  typedef logic [ScaleSpan-1:0] scaled_t;
  typedef logic [RemShiftWidth-1:0] rem_shift_t;
  typedef logic [RemSpan-1:0] rem_span_t;
  typedef logic [RemZeroWidth-1:0] rem_zero_t;

  typedef struct packed {
    logic       is_nan;
    logic       is_inf;
    logic       is_zero;
    logic       sign;
    product_t   product;
    zero_sum_t  zeros;
    exp_calc_t  exponent;
    scale_t     scale;
    exp_calc_t  rem_exponent;
    rem_shift_t rem_shift;
    rem_shift_t rem_shift_carried;
  } product_stage_t;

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

  // Unpack operands
  exp_t       a_exp;
  exp_t       b_exp;
  frac_t      a_frac;
  half_frac_t b_frac;
  exp_t       a_exp_eff;
  exp_t       b_exp_eff;
  sig_t       a_sig;
  half_sig_t  b_sig;

  assign a_exp = a[30:23];
  assign b_exp = b[14:7];
  assign a_frac = a[22:0];
  assign b_frac = b[6:0];
  assign a_exp_eff = (a_exp == '0) ? exp_t'(1) : a_exp;
  assign b_exp_eff = (b_exp == '0) ? exp_t'(1) : b_exp;
  assign a_sig = {a_exp != '0, a_frac};
  assign b_sig = {b_exp != '0, b_frac};

  // Classify specials
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;

  assign a_nan  = (a_exp == ExpMax) && (a_frac != '0);
  assign b_nan  = (b_exp == ExpMax) && (b_frac != '0);
  assign a_inf  = (a_exp == ExpMax) && (a_frac == '0);
  assign b_inf  = (b_exp == ExpMax) && (b_frac == '0);
  assign a_zero = (a_exp == '0) && (a_frac == '0);
  assign b_zero = (b_exp == '0) && (b_frac == '0);

  // Count leading zeros of subnormal significands
  zero_count_t      a_zeros;
  half_zero_count_t b_zeros;

  assign a_zeros = leading_zeros(a_sig);
  assign b_zeros = half_leading_zeros(b_sig);

  // Form exponents beside the multiply
  zero_sum_t zeros_sum;
  exp_calc_t exp_sum;
  exp_calc_t exponent;
  exp_calc_t scale_raw;
  scale_t    scale;

  assign zeros_sum = zero_sum_t'(a_zeros) + zero_sum_t'(b_zeros);
  assign exp_sum   = exp_calc_t'(a_exp_eff) + exp_calc_t'(b_exp_eff);
  assign exponent  = exp_sum - exp_calc_t'(Bias) - exp_calc_t'(zeros_sum);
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

  // Multiply significands
  product_stage_t product_next;

  always_comb begin
    product_next.is_nan            = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    product_next.is_inf            = a_inf || b_inf;
    product_next.is_zero           = a_zero || b_zero;
    product_next.sign              = a[31] ^ b[15];
    product_next.product           = product_t'(a_sig) * product_t'(b_sig);
    product_next.zeros             = zeros_sum;
    product_next.exponent          = exponent;
    product_next.scale             = scale;
    product_next.rem_exponent      = exponent - exp_calc_t'(RemExpOffset);
    product_next.rem_shift         = clamp_rem_shift(exponent - exp_calc_t'(1));
    product_next.rem_shift_carried = clamp_rem_shift(exponent);
  end

  // Register the product
  logic           product_valid;
  product_stage_t product_q;
  side_t          product_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    product_q    <= product_next;
    product_side <= in_side;
  end

  // Normalize the exact product so that its leading one is the top bit
  product_t  shifted;
  logic      carry;
  product_t  normalized;
  exp_calc_t result_exp;

  assign shifted    = product_q.product << product_q.zeros;
  assign carry      = shifted[ProductWidth-1];
  assign normalized = carry ? shifted : {shifted[ProductWidth-2:0], 1'b0};
  assign result_exp = product_q.exponent + exp_calc_t'(carry);

  // Round a normal product
  // The significand and its increment are formed side by side. A carry out
  // of the increment leaves a zero fraction one binade up.
  sig_t                   upper;
  low_t                   low;
  logic                   round_up;
  logic      [SigWidth:0] upper_next;
  exp_calc_t              normal_exp;
  frac_t                  normal_frac;

  assign upper = normalized[ProductWidth-1-:SigWidth];
  assign low = normalized[LowWidth-1:0];
  assign round_up = low[LowWidth-1] && ((|low[LowWidth-2:0]) || upper[0]);
  assign upper_next = {1'b0, upper} + (SigWidth + 1)'(1);
  assign normal_exp = result_exp + exp_calc_t'(round_up && upper_next[SigWidth]);
  assign normal_frac = round_up ? upper_next[FracWidth-1:0] : upper[FracWidth-1:0];

  // Scale and round a subnormal product
  // The sum of the rounded fraction and its increment may carry into bit 23,
  // which is then the exponent's low bit of the smallest normal.
  scaled_t               scaled;
  frac_t                 scaled_frac;
  logic                  sub_round_bit;
  logic                  sub_sticky_bit;
  logic                  sub_round_up;
  logic    [FracWidth:0] subnormal_value;

  assign scaled = scaled_t'(product_q.product) << product_q.scale;
  assign scaled_frac = scaled[ScaleFraction+:FracWidth];
  assign sub_round_bit = scaled[ScaleFraction-1];
  assign sub_sticky_bit = |scaled[ScaleFraction-2:0];
  assign sub_round_up = sub_round_bit && (sub_sticky_bit || scaled_frac[0]);
  assign subnormal_value = {1'b0, scaled_frac} + (FracWidth + 1)'(sub_round_up);

  // Select the product
  logic        underflow;
  logic        overflow;
  logic [31:0] result;

  assign underflow = (result_exp <= exp_calc_t'(0));
  assign overflow  = (normal_exp >= exp_calc_t'(ExpMax));

  always_comb begin
    if (product_q.is_nan) begin
      result = CanonicalNan;
    end else if (product_q.is_inf) begin
      result = {product_q.sign, ExpMax, frac_t'(0)};
    end else if (product_q.is_zero) begin
      result = {product_q.sign, 31'd0};
    end else if (underflow) begin
      result = {product_q.sign, 7'd0, subnormal_value};
    end else if (overflow) begin
      result = {product_q.sign, ExpMax, frac_t'(0)};
    end else begin
      result = {product_q.sign, normal_exp[ExpWidth-1:0], normal_frac};
    end
  end

  // Register the product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    prod     <= result;
    out_side <= product_side;
  end

  // Remainder of the rounded product
  if (Remainder) begin : gen_remainder
    // Count the product bits that rounding dropped or added
    // Rounding up adds 256 - low units, at most 128, so the count fits the
    // width of the low bits.
    low_t      count;
    logic      rem_sign;
    rem_zero_t count_zeros;
    logic      sub_inexact;

    assign count       = round_up ? -low : low;
    assign rem_sign    = product_q.sign ^ round_up;
    assign sub_inexact = sub_round_bit || sub_sticky_bit;

    // A remainder count of 128 is the only one with its top bit set
    always_comb begin
      count_zeros = rem_zero_t'(LowWidth - 1);
      for (int bit_index = 0; bit_index < LowWidth; bit_index++) begin
        if (count[bit_index]) begin
          count_zeros = rem_zero_t'(LowWidth - 1 - bit_index);
        end
      end
    end

    // Normalize a normal remainder
    // The leading one of the normalized count is implied.
    exp_calc_t rem_exp;
    /* verilator lint_off UNUSEDSIGNAL */
    low_t      count_normalized;
    /* verilator lint_on UNUSEDSIGNAL */

    assign count_normalized = count << count_zeros;
    assign rem_exp = product_q.rem_exponent + exp_calc_t'(carry) - exp_calc_t'(count_zeros);

    // Scale and round a subnormal remainder
    rem_shift_t rem_shift;
    rem_span_t  rem_scaled;
    frac_t      rem_frac;
    logic       rem_round_bit;
    logic       rem_sticky_bit;
    logic       rem_round_up;
    frac_t      rem_subnormal;

    assign rem_shift = carry ? product_q.rem_shift_carried : product_q.rem_shift;
    assign rem_scaled = rem_span_t'(count) << rem_shift;
    assign rem_frac = rem_scaled[LowWidth+:FracWidth];
    assign rem_round_bit = rem_scaled[LowWidth-1];
    assign rem_sticky_bit = |rem_scaled[LowWidth-2:0];
    assign rem_round_up = rem_round_bit && (rem_sticky_bit || rem_frac[0]);
    assign rem_subnormal = rem_frac + frac_t'(rem_round_up);

    // Select the remainder
    logic [31:0] remainder;

    // An exact product has a zero count and a +0 remainder. A subnormal
    // product is within 2^-150 of the exact one, so its remainder rounds to
    // a zero that keeps the sign of the dropped part.
    always_comb begin
      if (product_q.is_nan || product_q.is_inf || product_q.is_zero) begin
        remainder = '0;
      end else if (underflow) begin
        remainder = {sub_inexact && (product_q.sign ^ sub_round_up), 31'd0};
      end else if (overflow || (count == '0)) begin
        remainder = '0;
      end else if (rem_exp <= exp_calc_t'(0)) begin
        remainder = {rem_sign, exp_t'(0), rem_subnormal};
      end else begin
        remainder = {
          rem_sign,
          rem_exp[ExpWidth-1:0],
          count_normalized[LowWidth-2:0],
          (FracWidth - LowWidth + 1)'(0)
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

  logic valid_expected;
  logic inputs_known;

  assign valid_expected = $past(in_valid && rst_n, MulLatency) && $past(rst_n);
  assign inputs_known   = $past(!$isunknown({a, b}), MulLatency);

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
  assert property (product_valid && !$isunknown(
      product_q
  ) && underflow && !product_q.is_zero |-> product_q.scale <= scale_t'(ScaleMax));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
