// Merge node lane

module ion_merge_node
  import ion_pkg::*;
  import ion_fp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic        in_max,
    input  logic [31:0] left_s,
    input  logic [31:0] left_c,
    input  logic [31:0] right_s,
    input  logic [31:0] right_c,
    output logic        out_valid,
    output logic [31:0] out_s,
    output logic [31:0] out_c
);

  // Fill levels and side outputs that nothing uses stay unconnected
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [31:0] word_t;

  localparam word_t SignBit = 32'h8000_0000;
  localparam word_t PlusZero = 32'h0000_0000;

  // A forced result carries its sum from the first stage and takes its
  // compensation from the compensation adder, which then adds +0 at the end.
  // Its adder operands are +0, so its error term is +0 as well. Only a sum
  // that overflows leaves an infinite error term, and its compensation is
  // replaced by +0 after the last adder rather than before it.
  typedef struct packed {
    word_t major;
    word_t minor;
    logic  forced;
    word_t forced_s;
  } sum_side_t;

  typedef struct packed {
    word_t s;
    word_t minor;
    word_t comp;
    logic  forced;
    logic  overflow;
  } error_side_t;

  typedef struct packed {
    word_t s;
    word_t comp;
    logic  forced;
    logic  overflow;
  } low_side_t;

  typedef struct packed {
    word_t s;
    logic  overflow;
  } final_side_t;

  // Order the magnitudes both ways
  logic left_above;
  logic right_above;

  assign left_above  = magnitude_above(left_s[30:0], right_s[30:0]);
  assign right_above = magnitude_above(right_s[30:0], left_s[30:0]);

  // x > y for values that are not NaN, with the two zeros equal, given the
  // magnitude orders of the two
  function automatic logic greater(word_t x, word_t y, logic x_above, logic y_above);
    if ((x[30:0] == '0) && (y[30:0] == '0)) begin
      return 1'b0;
    end
    if (x[31] != y[31]) begin
      return !x[31];
    end
    if (!x[31]) begin
      return x_above;
    end
    return y_above;
  endfunction

  // Classify, order by magnitude and apply the rules that bypass the adders
  logic  left_major;
  logic  poison;
  logic  opposite_zeros;
  word_t major_next;
  word_t minor_next;
  word_t comp_left_next;
  word_t comp_right_next;
  logic  forced_next;
  word_t forced_s_next;

  assign left_major = !right_above;
  assign poison = is_nan(
      left_s[30:0]
  ) || is_nan(
      right_s[30:0]
  ) || (is_inf(
      left_s[30:0]
  ) && is_inf(
      right_s[30:0]
  ) && (left_s[31] != right_s[31]));
  assign opposite_zeros = (left_s[30:0] == '0) && (right_s[30:0] == '0) &&
      (left_s[31] != right_s[31]);

  always_comb begin
    major_next      = PlusZero;
    minor_next      = PlusZero;
    comp_left_next  = PlusZero;
    comp_right_next = PlusZero;
    forced_next     = 1'b1;
    forced_s_next   = PlusZero;
    if (in_max) begin
      if (is_nan(left_s[30:0]) || is_nan(right_s[30:0])) begin
        forced_s_next = Fp32CanonNan;
      end else if (opposite_zeros) begin
        forced_s_next = PlusZero;
      end else if (greater(right_s, left_s, right_above, left_above)) begin
        forced_s_next = right_s;
      end else begin
        forced_s_next = left_s;
      end
    end else if (poison) begin
      forced_s_next = Fp32CanonNan;
    end else if (is_inf(left_s[30:0])) begin
      forced_s_next = left_s;
    end else if (is_inf(right_s[30:0])) begin
      forced_s_next = right_s;
    end else begin
      forced_next     = 1'b0;
      major_next      = left_major ? left_s : right_s;
      minor_next      = left_major ? right_s : left_s;
      comp_left_next  = left_c;
      comp_right_next = right_c;
    end
  end

  // Operand register
  logic      operand_valid;
  sum_side_t operand_side;
  word_t     comp_left;
  word_t     comp_right;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      operand_side.major    <= major_next;
      operand_side.minor    <= minor_next;
      operand_side.forced   <= forced_next;
      operand_side.forced_s <= forced_s_next;
      comp_left             <= comp_left_next;
      comp_right            <= comp_right_next;
    end
  end

  // Add the pair and the two compensations
  logic      sum_valid;
  word_t     sum_raw;
  sum_side_t sum_side;
  logic      comp_valid;
  word_t     comp_sum;

  ion_fp32_add #(
      .side_t(sum_side_t)
  ) u_add_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (operand_valid),
      .a        (operand_side.major),
      .b        (operand_side.minor),
      .in_side  (operand_side),
      .out_valid(sum_valid),
      .sum      (sum_raw),
      .out_side (sum_side)
  );

  ion_fp32_add #(
      .side_t(logic)
  ) u_add_comp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (operand_valid),
      .a        (comp_left),
      .b        (comp_right),
      .in_side  (1'b0),
      .out_valid(comp_valid),
      .sum      (comp_sum),
      .out_side ()
  );

  // Treat an overflowed sum as a lone infinity
  logic        overflow;
  error_side_t error_side_in;

  assign overflow = !sum_side.forced && is_inf(sum_raw[30:0]);

  always_comb begin
    error_side_in.s        = sum_side.forced ? sum_side.forced_s : sum_raw;
    error_side_in.minor    = sum_side.minor;
    error_side_in.comp     = overflow ? PlusZero : comp_sum;
    error_side_in.forced   = sum_side.forced;
    error_side_in.overflow = overflow;
  end

  // Recover the rounding error, z = s - big
  logic        z_valid;
  word_t       z_value;
  error_side_t z_side;

  ion_fp32_add #(
      .side_t(error_side_t)
  ) u_add_z (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .a        (sum_raw),
      .b        (sum_side.major ^ SignBit),
      .in_side  (error_side_in),
      .out_valid(z_valid),
      .sum      (z_value),
      .out_side (z_side)
  );

  // Error term, e = small - z
  logic      e_valid;
  word_t     e_value;
  low_side_t e_side;
  low_side_t e_side_in;

  assign e_side_in.s        = z_side.s;
  assign e_side_in.comp     = z_side.comp;
  assign e_side_in.forced   = z_side.forced;
  assign e_side_in.overflow = z_side.overflow;

  ion_fp32_add #(
      .side_t(low_side_t)
  ) u_add_e (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (z_valid),
      .a        (z_side.minor),
      .b        (z_value ^ SignBit),
      .in_side  (e_side_in),
      .out_valid(e_valid),
      .sum      (e_value),
      .out_side (e_side)
  );

  // Compensation, c = (c1 + c2) + e
  final_side_t final_side_in;
  final_side_t out_side;
  word_t       c_value;

  assign final_side_in.s        = e_side.s;
  assign final_side_in.overflow = e_side.overflow;

  ion_fp32_add #(
      .side_t(final_side_t)
  ) u_add_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e_valid),
      .a        (e_side.comp),
      .b        (e_value),
      .in_side  (final_side_in),
      .out_valid(out_valid),
      .sum      (c_value),
      .out_side (out_side)
  );

  assign out_s = out_side.s;
  assign out_c = out_side.overflow ? PlusZero : c_value;

  // Assertions
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_merge_node_adders_aligned :
  assert property (sum_valid == comp_valid)
  else $error("ion_merge_node: pair and compensation sums out of step");

  ion_merge_node_forced_error_zero :
  assert property (e_valid && e_side.forced |-> e_value == PlusZero)
  else $error("ion_merge_node: forced result with error term %h", e_value);

  ion_merge_node_inputs_known :
  assert property (in_valid |-> !$isunknown(in_max))
  else $error("ion_merge_node: unknown control at issue");

endmodule
