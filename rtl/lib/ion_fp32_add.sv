// Binary32 adder

module ion_fp32_add #(
    parameter type side_t = logic
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic  [31:0] a,
    input  logic  [31:0] b,
    input  side_t        in_side,
    output logic         out_valid,
    output logic  [31:0] sum,
    output side_t        out_side
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FracWidth = 23;
  localparam int unsigned SigWidth = FracWidth + 1;
  // Significand with guard, round and sticky bits below it
  localparam int unsigned AlignWidth = SigWidth + 3;
  // Aligned significand plus a carry bit above it
  localparam int unsigned MagWidth = AlignWidth + 1;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned MaxShift = (1 << ShiftWidth) - 1;
  localparam int unsigned ShiftSpan = AlignWidth + MaxShift;
  localparam int unsigned CountWidth = $clog2(MagWidth);

  localparam logic [ExpWidth-1:0] ExpMax = '1;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [FracWidth-1:0] frac_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [AlignWidth-1:0] align_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic sign;
  } special_t;

  typedef struct packed {
    special_t special;
    logic     sign;
    logic     subtract;
    exp_t     exponent;
    sig_t     major;
    align_t   minor;
  } align_stage_t;

  typedef struct packed {
    special_t special;
    logic     sign;
    logic     subtract;
    exp_t     exponent;
    mag_t     magnitude;
    count_t   shift;
  } sum_stage_t;

  // Unpack operands
  logic  a_sign;
  logic  b_sign;
  exp_t  a_exp;
  exp_t  b_exp;
  frac_t a_frac;
  frac_t b_frac;
  exp_t  a_exp_eff;
  exp_t  b_exp_eff;
  sig_t  a_sig;
  sig_t  b_sig;

  assign a_sign = a[31];
  assign b_sign = b[31];
  assign a_exp = a[30:23];
  assign b_exp = b[30:23];
  assign a_frac = a[22:0];
  assign b_frac = b[22:0];

  // Subnormals share the exponent of the smallest normal
  assign a_exp_eff = (a_exp == '0) ? exp_t'(1) : a_exp;
  assign b_exp_eff = (b_exp == '0) ? exp_t'(1) : b_exp;
  assign a_sig = {a_exp != '0, a_frac};
  assign b_sig = {b_exp != '0, b_frac};

  // Classify specials
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  special_t special_in;

  assign a_nan = (a_exp == ExpMax) && (a_frac != '0);
  assign b_nan = (b_exp == ExpMax) && (b_frac != '0);
  assign a_inf = (a_exp == ExpMax) && (a_frac == '0);
  assign b_inf = (b_exp == ExpMax) && (b_frac == '0);

  always_comb begin
    special_in.is_nan = a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
    special_in.is_inf = a_inf || b_inf;
    special_in.sign   = a_inf ? a_sign : b_sign;
  end

  // Compare exponents
  logic [ExpWidth:0] a_minus_b;
  exp_t              b_minus_a;
  logic              b_exp_larger;
  logic              exp_equal;
  logic              b_sig_larger;
  logic              swap;
  exp_t              exp_diff;

  assign a_minus_b = {1'b0, a_exp_eff} - {1'b0, b_exp_eff};
  assign b_minus_a = b_exp_eff - a_exp_eff;
  assign b_exp_larger = a_minus_b[ExpWidth];
  assign exp_equal = (a_exp_eff == b_exp_eff);
  assign b_sig_larger = (b_sig > a_sig);
  assign exp_diff = b_exp_larger ? b_minus_a : a_minus_b[ExpWidth-1:0];

  // The full swap waits on the significand compare, but only the unshifted
  // operands use it. The shifter input is picked by exponent alone.
  assign swap = b_exp_larger || (exp_equal && b_sig_larger);

  // Align the smaller operand
  shift_t                 align_shift;
  sig_t                   shift_source;
  logic   [ShiftSpan-1:0] shift_window;
  align_t                 shifted;
  logic                   sticky;

  assign align_shift = (exp_diff > exp_t'(MaxShift)) ? shift_t'(MaxShift) : exp_diff[ShiftWidth-1:0];
  assign shift_source = b_exp_larger ? a_sig : b_sig;
  assign shift_window = {shift_source, {(ShiftSpan - SigWidth) {1'b0}}} >> align_shift;
  assign shifted = shift_window[ShiftSpan-1-:AlignWidth];
  assign sticky = |shift_window[MaxShift-1:0];

  align_stage_t align_next;

  always_comb begin
    align_next.special  = special_in;
    align_next.sign     = swap ? b_sign : a_sign;
    align_next.subtract = a_sign ^ b_sign;
    align_next.exponent = b_exp_larger ? b_exp_eff : a_exp_eff;
    align_next.major    = swap ? b_sig : a_sig;
    if (exp_equal) begin
      align_next.minor = swap ? {a_sig, 3'b000} : {b_sig, 3'b000};
    end else begin
      align_next.minor = {shifted[AlignWidth-1:1], shifted[0] | sticky};
    end
  end

  // Register the aligned operands
  logic         align_valid;
  align_stage_t align_q;
  side_t        align_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid <= 1'b0;
    end else begin
      align_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    align_q    <= align_next;
    align_side <= in_side;
  end

  // Add or subtract significands
  mag_t magnitude;
  mag_t minor_operand;

  assign minor_operand = align_q.subtract ? ~{1'b0, align_q.minor} : {1'b0, align_q.minor};
  assign magnitude = {1'b0, align_q.major, 3'b000} + minor_operand + mag_t'(align_q.subtract);

  // Cap the normalization shift at the exponent so that tiny results stay
  // subnormal. A marker bit limits the leading zero count.
  mag_t   limit_marker;
  count_t marker_index;
  mag_t   count_source;

  assign marker_index = count_t'(MagWidth - 1) - align_q.exponent[CountWidth-1:0];

  always_comb begin
    limit_marker = '0;
    if (align_q.exponent < exp_t'(MagWidth)) begin
      limit_marker[marker_index] = 1'b1;
    end
  end

  assign count_source = magnitude | limit_marker;

  // Count leading zeros
  count_t leading_zeros;

  always_comb begin
    leading_zeros = count_t'(MagWidth - 1);
    for (int bit_index = 0; bit_index < MagWidth; bit_index++) begin
      if (count_source[bit_index]) begin
        leading_zeros = count_t'(MagWidth - 1 - bit_index);
      end
    end
  end

  sum_stage_t sum_next;

  always_comb begin
    sum_next.special   = align_q.special;
    sum_next.sign      = align_q.sign;
    sum_next.subtract  = align_q.subtract;
    sum_next.exponent  = align_q.exponent;
    sum_next.magnitude = magnitude;
    sum_next.shift     = leading_zeros;
  end

  // Register the sum
  logic       sum_valid;
  sum_stage_t sum_q;
  side_t      sum_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= align_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_q    <= sum_next;
    sum_side <= align_side;
  end

  // Normalize
  mag_t              normalized;
  logic [ExpWidth:0] result_exp;
  logic              hidden;
  exp_t              packed_exp;

  assign normalized = sum_q.magnitude << sum_q.shift;
  assign result_exp = {1'b0, sum_q.exponent} + 1'b1 - {{(ExpWidth + 1 - CountWidth) {1'b0}}, sum_q.shift};
  assign hidden = normalized[MagWidth-1];
  assign packed_exp = hidden ? result_exp[ExpWidth-1:0] : '0;

  // Round to nearest even
  logic                          round_bit;
  logic                          sticky_bit;
  logic                          round_up;
  logic [ExpWidth+FracWidth-1:0] rounded;

  assign round_bit = normalized[3];
  assign sticky_bit = |normalized[2:0];
  assign round_up = round_bit && (sticky_bit || normalized[4]);
  assign rounded = {packed_exp, normalized[MagWidth-2-:FracWidth]} + (ExpWidth + FracWidth)'(round_up);

  // Select special results
  logic        is_zero;
  logic        overflow;
  logic [31:0] result;

  assign is_zero  = (sum_q.magnitude == '0);
  assign overflow = (result_exp == {1'b0, ExpMax});

  always_comb begin
    if (sum_q.special.is_nan) begin
      result = CanonicalNan;
    end else if (sum_q.special.is_inf) begin
      result = {sum_q.special.sign, ExpMax, frac_t'(0)};
    end else if (is_zero) begin
      result = {sum_q.sign && !sum_q.subtract, 31'd0};
    end else if (overflow) begin
      result = {sum_q.sign, ExpMax, frac_t'(0)};
    end else begin
      result = {sum_q.sign, rounded};
    end
  end

  // Register the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum      <= result;
    out_side <= sum_side;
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

  assign valid_expected = $past(in_valid && rst_n, 3) && $past(rst_n, 2) && $past(rst_n);
  assign inputs_known   = $past(!$isunknown({a, b}), 3);

  ion_out_valid_known :
  assert property (!$isunknown(out_valid));

  ion_valid_latency :
  assert property (out_valid == valid_expected);

  ion_sum_known :
  assert property (out_valid && inputs_known |-> !$isunknown(sum));

  ion_nan_canonical :
  assert property (out_valid && (sum[30:23] == ExpMax) && (sum[22:0] != '0) |-> sum == CanonicalNan);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
