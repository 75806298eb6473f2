// Bfloat16 multiplier with binary32 product

module ion_bf16_mul
  import ion_fp_pkg::*;
#(
    parameter type side_t    = logic,
    parameter bit  NegDouble = 1'b0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic  [15:0] a,
    input  logic  [15:0] b,
    input  side_t        in_side,
    output logic         out_valid,
    output logic  [31:0] prod,
    output side_t        out_side
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned HalfFracWidth = 7;
  localparam int unsigned FracWidth = 23;
  localparam int unsigned HalfSigWidth = HalfFracWidth + 1;
  localparam int unsigned ProductWidth = 2 * HalfSigWidth;
  localparam int unsigned ZeroCountWidth = $clog2(HalfSigWidth);
  localparam int unsigned ZeroSumWidth = ZeroCountWidth + 1;
  // Signed exponent range covers -139 to 382
  localparam int unsigned ExpCalcWidth = ExpWidth + 3;
  localparam int Bias = 127;

  // With NegDouble the result is -2ab rounded once. Doubling adds one to the
  // exponent before rounding, so that a product below the normal range rounds
  // at its doubled value and never as twice a rounded product.
  localparam int Doubling = NegDouble ? 1 : 0;

  // Subnormal results are the product scaled to units of 2^-149, which is
  // P * 2^(ea + eb - SubnormalOffset). Scales below -17 round to zero and
  // scales above 22 never give a subnormal, so the shift is clamped there.
  localparam int SubnormalOffset = 119 - Doubling;
  localparam int SubnormalShiftMin = -17;
  localparam int SubnormalShiftMax = 22;
  localparam int unsigned ScaleWidth = 6;
  localparam int unsigned ScaleFraction = -SubnormalShiftMin;
  localparam int unsigned ScaleSpan = FracWidth + ScaleFraction;
  localparam int ScaleBase = SubnormalOffset + SubnormalShiftMin;
  localparam int ScaleMax = SubnormalShiftMax - SubnormalShiftMin;

  localparam logic [ExpWidth-1:0] ExpMax = '1;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [HalfSigWidth-1:0] half_sig_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [ZeroCountWidth-1:0] zero_count_t;
  typedef logic [ZeroSumWidth-1:0] zero_sum_t;
  typedef logic signed [ExpCalcWidth-1:0] exp_calc_t;
  typedef logic [ScaleWidth-1:0] scale_t;
  typedef logic [ScaleSpan-1:0] scaled_t;
  typedef logic [FracWidth-1:0] frac_t;

  typedef struct packed {
    logic      is_nan;
    logic      is_inf;
    logic      is_zero;
    logic      sign;
    product_t  product;
    zero_sum_t zeros;
    exp_calc_t exponent;
    scale_t    scale;
  } product_stage_t;

  // Unpack operands
  bf16_fields_t a_op;
  bf16_fields_t b_op;

  assign a_op = bf16_unpack(a);
  assign b_op = bf16_unpack(b);

  // Classify specials
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;

  assign a_nan  = bf16_is_nan({a_op.exp, a_op.frac});
  assign b_nan  = bf16_is_nan({b_op.exp, b_op.frac});
  assign a_inf  = bf16_is_inf({a_op.exp, a_op.frac});
  assign b_inf  = bf16_is_inf({b_op.exp, b_op.frac});
  assign a_zero = bf16_is_zero({a_op.exp, a_op.frac});
  assign b_zero = bf16_is_zero({b_op.exp, b_op.frac});

  // Count leading zeros of subnormal significands
  zero_count_t a_zeros;
  zero_count_t b_zeros;

  always_comb begin
    a_zeros = '0;
    b_zeros = '0;
    for (int bit_index = 0; bit_index < HalfSigWidth; bit_index++) begin
      if (a_op.sig[bit_index]) begin
        a_zeros = zero_count_t'(HalfSigWidth - 1 - bit_index);
      end
      if (b_op.sig[bit_index]) begin
        b_zeros = zero_count_t'(HalfSigWidth - 1 - bit_index);
      end
    end
  end

  // Multiply significands and form exponents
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

  product_stage_t product_next;

  always_comb begin
    product_next.is_nan   = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    product_next.is_inf   = a_inf || b_inf;
    product_next.is_zero  = a_zero || b_zero;
    product_next.sign     = a_op.sign ^ b_op.sign ^ NegDouble;
    product_next.product  = product_t'(a_op.sig) * product_t'(b_op.sig);
    product_next.zeros    = zeros_sum;
    product_next.exponent = exp_sum - exp_calc_t'(Bias - Doubling) - exp_calc_t'(zeros_sum);
    product_next.scale    = scale;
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

  // Normalize the exact product
  product_t  normalized;
  logic      carry;
  exp_calc_t result_exp;
  frac_t     normal_frac;

  assign normalized = product_q.product << product_q.zeros;
  assign carry = normalized[ProductWidth-1];
  assign result_exp = product_q.exponent + exp_calc_t'(carry);
  assign normal_frac = carry ? {normalized[ProductWidth-2:0], {(FracWidth - ProductWidth + 1) {1'b0}}}
                             : {normalized[ProductWidth-3:0], {(FracWidth - ProductWidth + 2) {1'b0}}};

  // Scale and round a subnormal result
  // Rounding needs bits below the fraction, so it happens only where the
  // product is shifted right and leaves fewer bits than the product has. The
  // increment then stays within the low bits and never reaches the exponent.
  scaled_t                    scaled;
  frac_t                      scaled_frac;
  logic                       round_bit;
  logic                       sticky_bit;
  logic                       round_up;
  logic    [ProductWidth-1:0] rounded_low;
  frac_t                      subnormal_frac;

  assign scaled = scaled_t'(product_q.product) << product_q.scale;
  assign scaled_frac = scaled[ScaleFraction+:FracWidth];
  assign round_bit = scaled[ScaleFraction-1];
  assign sticky_bit = |scaled[ScaleFraction-2:0];
  assign round_up = round_bit && (sticky_bit || scaled[ScaleFraction]);
  assign rounded_low = scaled_frac[ProductWidth-1:0] + ProductWidth'(round_up);
  assign subnormal_frac = {scaled_frac[FracWidth-1:ProductWidth], rounded_low};

  // Select the result
  logic        underflow;
  logic        overflow;
  logic [31:0] result;

  assign underflow = (result_exp <= exp_calc_t'(0));
  assign overflow  = (result_exp >= exp_calc_t'(ExpMax));

  always_comb begin
    if (product_q.is_nan) begin
      result = CanonicalNan;
    end else if (product_q.is_inf || (overflow && !product_q.is_zero)) begin
      result = {product_q.sign, ExpMax, frac_t'(0)};
    end else if (product_q.is_zero) begin
      result = {product_q.sign, 31'd0};
    end else if (underflow) begin
      result = {product_q.sign, exp_t'(0), subnormal_frac};
    end else begin
      result = {product_q.sign, result_exp[ExpWidth-1:0], normal_frac};
    end
  end

  // Register the result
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

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count the edges since reset, up to the latency. A reset of any length
  // inside the window clears the pipeline, so every edge of it must count.
  localparam int unsigned Latency = 2;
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
  assert property (out_valid && inputs_known |-> !$isunknown(prod));

  ion_nan_canonical :
  assert property (out_valid && (prod[30:23] == ExpMax) && (prod[22:0] != '0) |-> prod == CanonicalNan);

  ion_round_within_low :
  assert property (product_valid && !$isunknown(
      product_q
  ) && round_up |-> scaled_frac[FracWidth-1:ProductWidth-1] == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
