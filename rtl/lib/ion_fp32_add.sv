// Binary32 adder

module ion_fp32_add
  import ion_fp_pkg::*;
#(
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
  localparam int unsigned GuardWidth = 3;
  localparam int unsigned AlignWidth = SigWidth + GuardWidth;
  // Aligned significand plus a carry bit above it
  localparam int unsigned MagWidth = AlignWidth + 1;
  // Lower part of the significand adder, whose carry selects the upper part
  localparam int unsigned LowWidth = MagWidth / 2;
  // Aligned bits above the sticky bit
  localparam int unsigned KeptWidth = AlignWidth - 1;
  localparam int unsigned ShiftWidth = 5;
  // Difference of the near path, a significand and its guard bit
  localparam int unsigned NearWidth = SigWidth + 1;
  localparam int unsigned CountWidth = $clog2(NearWidth + 1);

  localparam logic [ExpWidth-1:0] ExpMax = '1;
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [ExpWidth:0] exp_diff_t;
  typedef logic [FracWidth-1:0] frac_t;
  typedef logic [SigWidth-1:0] sig_t;
  typedef logic [KeptWidth-1:0] kept_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [LowWidth-1:0] low_t;
  typedef logic [MagWidth-LowWidth-1:0] high_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [NearWidth-1:0] near_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic sign;
  } special_t;

  // The aligned value is the smaller operand shifted to the exponent of the
  // larger one, with its sticky bit. Where both exponents are the same, it
  // holds both operands XORed instead. A near subtraction has exponents at
  // most one apart.
  typedef struct packed {
    special_t special;
    logic     sign;
    logic     subtract;
    logic     near_subtract;
    logic     same_exponent;
    exp_t     exponent;
    sig_t     major;
    mag_t     aligned;
  } align_stage_t;

  typedef struct packed {
    special_t special;
    logic     sign;
    logic     subtract;
    logic     near_subtract;
    exp_t     exponent;
    low_t     low;
    logic     carry;
    high_t    high;
    high_t    high_carried;
    count_t   count;
    logic     capped;
  } sum_stage_t;

  // Shift a significand right, keeping the bits above the sticky position.
  // The lowest level goes first, because the high bits of a difference are
  // the last to leave its carry chain.
  function automatic kept_t align_kept(sig_t sig, shift_t shift);
    kept_t value;
    value = {sig, 2'b00};
    for (int level = 0; level < ShiftWidth; level++) begin
      if (shift[level]) begin
        value = value >> (1 << level);
      end
    end
    return value;
  endfunction

  // Add exponents with a carry in
  // The carries are formed by a parallel prefix, in log depth rather than as
  // the ripple chain that a plain add maps to. It returns the carry out above
  // the sum.
  function automatic logic [ExpWidth:0] exp_add(exp_t x, exp_t y, logic carry_in);
    exp_t generate_bits;
    exp_t propagate_bits;
    exp_t group_generate;
    exp_t group_propagate;
    generate_bits = x & y;
    propagate_bits = x ^ y;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    group_generate[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < ExpWidth; span = span * 2) begin
      for (int bit_index = ExpWidth - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return {group_generate[ExpWidth-1], propagate_bits ^ {group_generate[ExpWidth-2:0], carry_in}};
  endfunction

  // Subtract exponents, with the sign of the difference above it
  function automatic exp_diff_t exp_difference(exp_t x, exp_t y);
    logic [ExpWidth:0] total;
    total = exp_add(x, ~y, 1'b1);
    return {!total[ExpWidth], total[ExpWidth-1:0]};
  endfunction

  function automatic shift_t trailing_zeros(sig_t sig);
    shift_t count;
    count = shift_t'(SigWidth);
    for (int bit_index = SigWidth - 1; bit_index >= 0; bit_index--) begin
      if (sig[bit_index]) begin
        count = shift_t'(bit_index);
      end
    end
    return count;
  endfunction

  // Unpack operands
  fp32_fields_t a_op;
  fp32_fields_t b_op;

  assign a_op = fp32_unpack(a);
  assign b_op = fp32_unpack(b);

  // Classify specials
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  special_t special_in;

  assign a_nan = is_nan({a_op.exp, a_op.frac});
  assign b_nan = is_nan({b_op.exp, b_op.frac});
  assign a_inf = is_inf({a_op.exp, a_op.frac});
  assign b_inf = is_inf({b_op.exp, b_op.frac});

  always_comb begin
    special_in.is_nan = a_nan || b_nan || (a_inf && b_inf && (a_op.sign != b_op.sign));
    special_in.is_inf = a_inf || b_inf;
    special_in.sign   = a_inf ? a_op.sign : b_op.sign;
  end

  // Compare exponents
  // The shifters take the difference of the raw exponents, so that no
  // subnormal test lies ahead of the subtraction. The swap compares the raw
  // exponents and the significands in trees instead, where a subnormal's
  // exponent and an exponent of 1 count as equal.
  exp_diff_t a_minus_b;
  exp_diff_t b_minus_a;
  logic      b_exp_larger;
  logic      b_exp_above;
  logic      exp_same;
  logic      exp_equal;
  logic      exp_near;
  logic      b_sig_larger;
  logic      swap;
  logic      subtract;

  assign a_minus_b = exp_difference(a_op.exp, b_op.exp);
  assign b_minus_a = exp_difference(b_op.exp, a_op.exp);
  assign b_exp_larger = a_minus_b[ExpWidth];
  assign exp_same = (a_op.exp == b_op.exp);
  assign exp_equal = exp_same || ((a_op.exp[ExpWidth-1:1] == '0) && (b_op.exp[ExpWidth-1:1] == '0));
  assign exp_near = exp_same || (a_minus_b == exp_diff_t'(1)) || (b_minus_a == exp_diff_t'(1)) ||
      ((a_op.exp == '0) && (b_op.exp == exp_t'(2))) || ((b_op.exp == '0) && (a_op.exp == exp_t'(2)));
  assign b_sig_larger = magnitude_above(31'(b_op.sig), 31'(a_op.sig));
  assign b_exp_above = magnitude_above(
      31'(b_op.exp), 31'(a_op.exp)
  ) && !((a_op.exp == '0) && (b_op.exp == exp_t'(1)));
  assign swap = b_exp_above || (exp_equal && b_sig_larger);
  assign subtract = a_op.sign ^ b_op.sign;

  // Move a subnormal up one place against a normal operand
  // Its exponent counts as 1 but enters the difference as 0, so the extra
  // place of shift is made up here, beside the subtraction.
  logic a_double;
  logic b_double;
  sig_t a_shift_sig;
  sig_t b_shift_sig;

  assign a_double = (a_op.exp == '0) && (b_op.exp != '0);
  assign b_double = (b_op.exp == '0) && (a_op.exp != '0);
  assign a_shift_sig = a_double ? {a_op.frac, 1'b0} : a_op.sig;
  assign b_shift_sig = b_double ? {b_op.frac, 1'b0} : b_op.sig;

  // Align each operand to the other's exponent
  // Each shifter takes the low bits of its own difference and is cleared by
  // the upper bits, which also clear it when its operand is the larger one.
  // The two results are then XORed, so that neither shifter waits for the
  // exponent compare. Equal exponents leave both operands unshifted, and the
  // sum stage takes the larger one back out of the XOR.
  logic   a_beyond;
  logic   b_beyond;
  kept_t  a_kept;
  kept_t  b_kept;
  kept_t  kept;
  shift_t a_zeros;
  shift_t b_zeros;
  logic   a_sticky;
  logic   b_sticky;
  logic   sticky;

  assign a_beyond = (b_minus_a[ExpWidth:ShiftWidth] != '0);
  assign b_beyond = (a_minus_b[ExpWidth:ShiftWidth] != '0);
  assign a_kept = a_beyond ? '0 : align_kept(a_shift_sig, b_minus_a[ShiftWidth-1:0]);
  assign b_kept = b_beyond ? '0 : align_kept(b_shift_sig, a_minus_b[ShiftWidth-1:0]);
  assign kept = a_kept ^ b_kept;

  // Form the sticky bit beside the shifters
  // A significand bit i reaches the sticky position once the other exponent
  // is larger by at least i + 3, or one more for a subnormal moved up, so the
  // trailing zero count decides it. That bound stays below 32 for a nonzero
  // significand, so the low five bits of the difference are compared. The
  // test fails for the operand with the larger exponent, so the two results
  // are ORed rather than selected by the swap.
  assign a_zeros = trailing_zeros(a_op.sig);
  assign b_zeros = trailing_zeros(b_op.sig);
  assign a_sticky = (a_op.sig != '0) && !b_minus_a[ExpWidth] &&
      ((b_minus_a[ExpWidth-1:ShiftWidth] != '0) ||
       (b_minus_a[ShiftWidth-1:0] >= a_zeros + shift_t'(3) + shift_t'(a_double)));
  assign b_sticky = (b_op.sig != '0) && !a_minus_b[ExpWidth] &&
      ((a_minus_b[ExpWidth-1:ShiftWidth] != '0) ||
       (a_minus_b[ShiftWidth-1:0] >= b_zeros + shift_t'(3) + shift_t'(b_double)));
  assign sticky = a_sticky || b_sticky;

  align_stage_t align_next;

  always_comb begin
    align_next.special       = special_in;
    align_next.sign          = swap ? b_op.sign : a_op.sign;
    align_next.subtract      = subtract;
    align_next.near_subtract = subtract && exp_near;
    align_next.same_exponent = exp_same;
    align_next.exponent      = b_exp_larger ? b_op.exp_eff : a_op.exp_eff;
    align_next.major         = swap ? b_op.sig : a_op.sig;
    align_next.aligned       = {1'b0, kept, sticky};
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

  // Take the larger operand out of equal exponents, and invert for a subtraction
  // Both are made after the register rather than before it, because the
  // alignment is the longer stage.
  mag_t aligned;
  mag_t addend;

  assign aligned = align_q.same_exponent ?
      (align_q.aligned ^ {1'b0, align_q.major, GuardWidth'(0)}) : align_q.aligned;
  assign addend = aligned ^ {MagWidth{align_q.subtract}};

  // Add or subtract significands
  // The major operand has no bits below its significand, so the low bits of
  // the sum are the addend's own, and their carry comes from those three bits
  // alone. The upper part is formed for either carry from the lower part and
  // registered both ways, so that no carry chain runs the full width.
  logic                          guard_carry;
  logic  [       GuardWidth-1:0] guard_sum;
  logic  [LowWidth-GuardWidth:0] low_sum;
  high_t                         high_sum;
  high_t                         high_sum_carried;

  assign guard_carry = align_q.subtract && (aligned[GuardWidth-1:0] == '0);
  assign guard_sum = addend[GuardWidth-1:0] + GuardWidth'(align_q.subtract);
  assign low_sum = {1'b0, align_q.major[LowWidth-GuardWidth-1:0]} +
      {1'b0, addend[LowWidth-1:GuardWidth]} +
      (LowWidth - GuardWidth + 1)'(guard_carry);
  assign high_sum = {1'b0, align_q.major[SigWidth-1:LowWidth-GuardWidth]} +
      addend[MagWidth-1:LowWidth];
  assign high_sum_carried = {1'b0, align_q.major[SigWidth-1:LowWidth-GuardWidth]} +
      addend[MagWidth-1:LowWidth] + high_t'(1);

  // Anticipate the leading one of a near difference
  // Only a near subtraction can cancel more than one place. Its operands
  // have no round or sticky bits, and the major one is the larger. The
  // indicator's first one is at the leading one of the difference or one
  // place above it.
  near_t near_major;
  near_t near_addend;
  near_t indicator;

  assign near_major = {align_q.major, 1'b0};
  assign near_addend = addend[MagWidth-2-:NearWidth];
  assign indicator = ~(near_major ^ near_addend) &
      ({near_major[NearWidth-2:0], 1'b0} | {near_addend[NearWidth-2:0], 1'b1});

  // Cap the count at the exponent so that tiny results stay subnormal
  near_t  limit_marker;
  count_t marker_index;
  near_t  count_source;
  count_t count;
  logic   capped;

  assign marker_index = count_t'(NearWidth) - align_q.exponent[CountWidth-1:0];

  always_comb begin
    limit_marker = '0;
    if (align_q.exponent <= exp_t'(NearWidth)) begin
      limit_marker[marker_index] = 1'b1;
    end
  end

  assign count_source = indicator | limit_marker;

  always_comb begin
    count = count_t'(NearWidth);
    for (int bit_index = 0; bit_index < NearWidth; bit_index++) begin
      if (count_source[bit_index]) begin
        count = count_t'(NearWidth - 1 - bit_index);
      end
    end
  end

  assign capped = (align_q.exponent <= exp_t'(NearWidth)) &&
      (count == align_q.exponent[CountWidth-1:0] - count_t'(1));

  sum_stage_t sum_next;

  always_comb begin
    sum_next.special       = align_q.special;
    sum_next.sign          = align_q.sign;
    sum_next.subtract      = align_q.subtract;
    sum_next.near_subtract = align_q.near_subtract;
    sum_next.exponent      = align_q.exponent;
    sum_next.low           = {low_sum[LowWidth-GuardWidth-1:0], guard_sum};
    sum_next.carry         = low_sum[LowWidth-GuardWidth];
    sum_next.high          = high_sum;
    sum_next.high_carried  = high_sum_carried;
    sum_next.count         = count;
    sum_next.capped        = capped;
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

  // Select the upper part of the sum
  mag_t magnitude;

  assign magnitude = {sum_q.carry ? sum_q.high_carried : sum_q.high, sum_q.low};

  // Choose the path
  // A near difference whose leading one stays in place may need rounding, so
  // the far path takes it.
  logic near_path;

  assign near_path = sum_q.near_subtract && !magnitude[MagWidth-2];

  // Normalize the near difference, which is exact
  near_t                          near_difference;
  near_t                          near_shifted;
  logic                           near_adjust;
  near_t                          near_normalized;
  exp_t                           near_exp;
  exp_t                           near_exp_adjusted;
  logic  [ExpWidth+FracWidth-1:0] near_result;

  assign near_difference = magnitude[MagWidth-2-:NearWidth];
  assign near_shifted = near_difference << sum_q.count;
  assign near_adjust = !near_shifted[NearWidth-1] && !sum_q.capped;
  assign near_normalized = near_adjust ? {near_shifted[NearWidth-2:0], 1'b0} : near_shifted;

  // Each exponent has its own prefix adder, so that the adjustment only
  // selects between them. Synthesis merged two plain subtractions into one
  // with the adjustment as its borrow, which put the borrow chain behind the
  // shifter.
  assign near_exp = exp_t'(exp_add(sum_q.exponent, ~exp_t'(sum_q.count), 1'b1));
  assign near_exp_adjusted = exp_t'(exp_add(sum_q.exponent, ~exp_t'(sum_q.count), 1'b0));

  always_comb begin
    near_result[FracWidth-1:0] = near_normalized[NearWidth-2:1];
    if (!near_normalized[NearWidth-1]) begin
      near_result[ExpWidth+FracWidth-1:FracWidth] = '0;
    end else if (near_adjust) begin
      near_result[ExpWidth+FracWidth-1:FracWidth] = near_exp_adjusted;
    end else begin
      near_result[ExpWidth+FracWidth-1:FracWidth] = near_exp;
    end
  end

  // Round the far sum, normalized by at most one place either way
  // The significand above the lowest rounding position and its increment
  // are formed side by side, and each rounding position selects from them.
  // The exponent for a carry out of the rounding is formed beside the base
  // exponent in the same way, so that the carry selects rather than adds.
  frac_t                          upper;
  frac_t                          upper_next;
  logic                           far_carry;
  logic                           far_keep;
  logic                           round_up;
  logic                           frac_carry;
  logic                           hidden;
  exp_t                           far_base_exp;
  exp_t                           far_carried_exp;
  exp_t                           exponent_down;
  exp_t                           exponent_up;
  exp_t                           exponent_up_twice;
  frac_t                          far_frac;
  logic  [ExpWidth+FracWidth-1:0] far_result;
  logic                           overflow;
  mag_t                           far_sum;

  assign far_sum = magnitude;
  assign exponent_down = sum_q.exponent - exp_t'(1);
  assign exponent_up = sum_q.exponent + exp_t'(1);
  assign exponent_up_twice = sum_q.exponent + exp_t'(2);
  assign upper = far_sum[MagWidth-2-:FracWidth];
  assign upper_next = upper + frac_t'(1);
  assign far_carry = far_sum[MagWidth-1];
  assign far_keep = far_sum[MagWidth-2] || (sum_q.exponent == exp_t'(1));

  always_comb begin
    if (far_carry) begin
      round_up        = far_sum[3] && ((|far_sum[2:0]) || far_sum[4]);
      frac_carry      = round_up && (&far_sum[MagWidth-2:4]);
      hidden          = 1'b1;
      far_base_exp    = exponent_up;
      far_carried_exp = exponent_up_twice;
      far_frac        = round_up ? upper_next : upper;
    end else if (far_keep) begin
      round_up = far_sum[2] && ((|far_sum[1:0]) || far_sum[3]);
      frac_carry = round_up && (&far_sum[MagWidth-3:3]);
      hidden = far_sum[MagWidth-2];
      far_base_exp = sum_q.exponent;
      far_carried_exp = exponent_up;
      far_frac = {
        (round_up && far_sum[3]) ? upper_next[FracWidth-2:0] : upper[FracWidth-2:0],
        far_sum[3] ^ round_up
      };
    end else begin
      round_up = far_sum[1] && (far_sum[0] || far_sum[2]);
      frac_carry = round_up && (&far_sum[MagWidth-4:2]);
      hidden = far_sum[MagWidth-3];
      far_base_exp = exponent_down;
      far_carried_exp = sum_q.exponent;
      far_frac = {
        (round_up && far_sum[3] && far_sum[2]) ? upper_next[FracWidth-3:0] : upper[FracWidth-3:0],
        far_sum[3:2] + 2'(round_up)
      };
    end
  end

  assign far_result[FracWidth-1:0] = far_frac;
  assign far_result[ExpWidth+FracWidth-1:FracWidth] = !hidden ? exp_t'(frac_carry) :
      (frac_carry ? far_carried_exp : far_base_exp);
  assign overflow = far_carry && (sum_q.exponent == ExpMax - exp_t'(1));

  // Select special results
  logic        sum_zero;
  logic [31:0] result;

  assign sum_zero = (magnitude == '0);

  always_comb begin
    if (sum_q.special.is_nan) begin
      result = CanonicalNan;
    end else if (sum_q.special.is_inf) begin
      result = {sum_q.special.sign, ExpMax, frac_t'(0)};
    end else if (sum_zero) begin
      result = {sum_q.sign && !sum_q.subtract, 31'd0};
    end else if (near_path) begin
      result = {sum_q.sign, near_result};
    end else if (overflow) begin
      result = {sum_q.sign, ExpMax, frac_t'(0)};
    end else begin
      result = {sum_q.sign, far_result};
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

  // Count the edges since reset, up to the latency. A reset of any length
  // inside the window clears the pipeline, so every edge of it must count.
  localparam int unsigned Latency = 3;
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
  logic sum_known;

  assign valid_expected = $past(in_valid, Latency) && (run_cycles == RunWidth'(Latency));
  assign inputs_known   = $past(!$isunknown({a, b}), Latency);
  assign sum_known      = sum_valid && !$isunknown(sum_q);

  // Reference sticky bit, the OR of every bit that the alignment drops
  exp_diff_t a_minus_b_effective;
  logic      b_dropped;
  logic      sticky_checked;

  assign a_minus_b_effective = {1'b0, a_op.exp_eff} - {1'b0, b_op.exp_eff};
  assign sticky_checked = in_valid && !$isunknown({a, b}) && !a_minus_b_effective[ExpWidth];

  always_comb begin
    if (a_minus_b_effective < exp_diff_t'(3)) begin
      b_dropped = 1'b0;
    end else if (a_minus_b_effective >= exp_diff_t'(AlignWidth)) begin
      b_dropped = (b_op.sig != '0);
    end else begin
      b_dropped = |(b_op.sig & ((sig_t'(1) << (a_minus_b_effective - exp_diff_t'(2))) - sig_t'(1)));
    end
  end

  // Reference leading zero count of the near difference
  count_t near_zeros;

  always_comb begin
    near_zeros = count_t'(NearWidth);
    for (int bit_index = 0; bit_index < NearWidth; bit_index++) begin
      if (near_difference[bit_index]) begin
        near_zeros = count_t'(NearWidth - 1 - bit_index);
      end
    end
  end

  ion_out_valid_known :
  assert property (!$isunknown(out_valid));

  ion_valid_latency :
  assert property (out_valid == valid_expected);

  ion_sum_known :
  assert property (out_valid && inputs_known |-> !$isunknown(sum));

  ion_nan_canonical :
  assert property (out_valid && (sum[30:23] == ExpMax) && (sum[22:0] != '0) |-> sum == CanonicalNan);

  ion_sticky_from_zeros :
  assert property (sticky_checked |-> b_sticky == b_dropped);

  ion_major_not_smaller :
  assert property (sum_known && sum_q.subtract |-> !magnitude[MagWidth-1]);

  ion_count_within_one :
  assert property (sum_known && near_path && !sum_zero |->
      sum_q.capped ? (near_zeros >= sum_q.count) :
          ((near_zeros == sum_q.count) || (near_zeros == sum_q.count + count_t'(1))));

  ion_near_exact :
  assert property (sum_known && near_path |-> !near_normalized[0]);

  ion_far_one_place :
  assert property (sum_known && !near_path && !sum_zero |->
      (far_sum[MagWidth-1-:3] != '0) || (sum_q.exponent == exp_t'(1)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
