// Accumulator lane

module ion_accum_lane
  import ion_pkg::*;
  import ion_fp_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS,
    // A widened bf16 element needs only its upper half
    localparam int unsigned ValueWidth = Cfg.quant ? 32 : 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     mul_valid_i,
    input  logic [   ValueWidth-1:0] value_i,
    input  logic [             15:0] weight_i,
    input  logic                     op_valid_i,
    input  logic                     op_first_i,
    input  logic                     op_max_i,
    input  logic                     op_q8_weighted_i,
    input  logic [LaneWordWidth-1:0] pair_i,
    output logic                     word_valid_o,
    output logic [LaneWordWidth-1:0] word_o
);

  localparam int unsigned FpWidth = 32;

  typedef logic [FpWidth-1:0] fp_t;

  localparam fp_t SignBit = 32'h8000_0000;
  localparam fp_t PlusZero = '0;

  // Values that travel beside the first and second additions
  typedef struct packed {
    logic kahan;
    fp_t  sum;
    fp_t  keep;
  } early_side_t;

  // Values that travel beside the third and fourth additions
  typedef struct packed {
    logic kahan;
    logic overflow;
    fp_t  sum;
    fp_t  keep;
  } late_side_t;

  // Map a value to an unsigned key that orders like the numbers, with -0 below +0
  function automatic fp_t order_key(fp_t value);
    return value[31] ? ~value : (value | SignBit);
  endfunction

  // Form the product, and in build Q its remainder
  logic product_valid;
  fp_t  product;
  fp_t  remainder;
  logic product_side;

  if (Cfg.quant) begin : gen_quant_mul
    ion_fp32_bf16_mul #(
        .side_t   (logic),
        .Remainder(1'b1)
    ) u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mul_valid_i),
        .a        (value_i),
        .b        (weight_i),
        .in_side  (mul_valid_i),
        .out_valid(product_valid),
        .prod     (product),
        .rem      (remainder),
        .out_side (product_side)
    );
  end else begin : gen_bf16_mul
    ion_bf16_mul #(
        .side_t(logic)
    ) u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mul_valid_i),
        .a        (value_i),
        .b        (weight_i),
        .in_side  (mul_valid_i),
        .out_valid(product_valid),
        .prod     (product),
        .out_side (product_side)
    );

    assign remainder = PlusZero;
  end

  // Start a Q8 weighted partial with the remainder as its compensation
  fp_t first_comp;

  assign first_comp = op_q8_weighted_i ? remainder : PlusZero;

  // Split the stored pair
  fp_t old_sum;
  fp_t old_comp;

  assign old_sum  = pair_i[FpWidth-1:0];
  assign old_comp = pair_i[LaneWordWidth-1:FpWidth];

  // Decide the step from the special values
  logic sum_nan;
  logic sum_inf;
  logic prod_nan;
  logic prod_inf;
  logic poison;
  logic prod_wins;
  fp_t max_value;
  early_side_t op_next;

  assign sum_nan   = is_nan(old_sum[30:0]);
  assign sum_inf   = is_inf(old_sum[30:0]);
  assign prod_nan  = is_nan(product[30:0]);
  assign prod_inf  = is_inf(product[30:0]);
  assign poison    = sum_nan || prod_nan || (sum_inf && prod_inf && (old_sum[31] != product[31]));
  assign prod_wins = order_key(product) > order_key(old_sum);
  assign max_value = (sum_nan || prod_nan) ? Fp32CanonNan : (prod_wins ? product : old_sum);

  // A Kahan step carries the old sum in sum and the old compensation, and
  // later y, in keep. Every other case carries the final pair in the same
  // fields past the adders.
  always_comb begin
    op_next.kahan = 1'b0;
    op_next.sum   = product;
    op_next.keep  = PlusZero;
    if (op_first_i) begin
      op_next.sum  = product;
      op_next.keep = first_comp;
    end else if (op_max_i) begin
      op_next.sum = max_value;
    end else if (poison) begin
      op_next.sum = Fp32CanonNan;
    end else if (sum_inf) begin
      op_next.sum  = old_sum;
      op_next.keep = old_comp;
    end else if (!prod_inf) begin
      op_next.kahan = 1'b1;
      op_next.sum   = old_sum;
      op_next.keep  = old_comp;
    end
  end

  // Register the operands
  logic        op_valid;
  early_side_t op;
  fp_t         op_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= op_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    op         <= op_next;
    op_product <= product;
  end

  // Compute y = p + c
  logic        y_valid;
  fp_t         y_sum;
  early_side_t y_side;

  ion_fp32_add #(
      .side_t(early_side_t)
  ) u_add_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid),
      .a        (op_product),
      .b        (op.keep),
      .in_side  (op),
      .out_valid(y_valid),
      .sum      (y_sum),
      .out_side (y_side)
  );

  // Compute t = s + y
  early_side_t t_side_in;
  logic        t_valid;
  fp_t         t_sum;
  early_side_t t_side;

  always_comb begin
    t_side_in.kahan = y_side.kahan;
    t_side_in.sum   = y_side.sum;
    t_side_in.keep  = y_side.kahan ? y_sum : y_side.keep;
  end

  ion_fp32_add #(
      .side_t(early_side_t)
  ) u_add_t (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (y_valid),
      .a        (y_side.sum),
      .b        (y_sum),
      .in_side  (t_side_in),
      .out_valid(t_valid),
      .sum      (t_sum),
      .out_side (t_side)
  );

  // Compute z = t - s
  late_side_t z_side_in;
  logic       z_valid;
  fp_t        z_sum;
  late_side_t z_side;

  always_comb begin
    z_side_in.kahan    = t_side.kahan;
    z_side_in.overflow = t_side.kahan && is_inf(t_sum[30:0]);
    z_side_in.sum      = t_side.kahan ? t_sum : t_side.sum;
    z_side_in.keep     = t_side.keep;
  end

  ion_fp32_add #(
      .side_t(late_side_t)
  ) u_add_z (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t_valid),
      .a        (t_sum),
      .b        (t_side.sum ^ SignBit),
      .in_side  (z_side_in),
      .out_valid(z_valid),
      .sum      (z_sum),
      .out_side (z_side)
  );

  // Compute c = y - z
  logic       c_valid;
  fp_t        c_sum;
  late_side_t c_side;

  ion_fp32_add #(
      .side_t(late_side_t)
  ) u_add_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (z_valid),
      .a        (z_side.keep),
      .b        (z_sum ^ SignBit),
      .in_side  (z_side),
      .out_valid(c_valid),
      .sum      (c_sum),
      .out_side (c_side)
  );

  // Select the new pair
  fp_t new_comp;

  always_comb begin
    if (!c_side.kahan) begin
      new_comp = c_side.keep;
    end else if (c_side.overflow) begin
      new_comp = PlusZero;
    end else begin
      new_comp = c_sum;
    end
  end

  if (Cfg.quant) begin : gen_remainder_add
    localparam int unsigned CarryStages = 4 * AddLatency;

    typedef struct packed {
      logic add;
      fp_t  remainder;
    } carry_t;

    typedef struct packed {
      logic add;
      fp_t  sum;
      fp_t  comp;
    } final_side_t;

    // Carry the remainder beside the four Kahan additions
    carry_t carry[CarryStages+1];

    always_ff @(posedge clk) begin
      carry[0] <= '{add: op_q8_weighted_i && op_next.kahan, remainder: remainder};
      for (int unsigned index = 1; index <= CarryStages; index++) begin
        carry[index] <= carry[index-1];
      end
    end

    // Compute c = (y - z) + p_lo
    // Every row passes through this adder so that all rows take the same
    // number of cycles, but only a Q8 weighted Kahan step whose t stayed
    // finite keeps its sum. Any other row keeps the pair selected above,
    // because adding +0 would turn a -0 compensation into +0.
    final_side_t final_side_in;
    logic        final_valid;
    fp_t         final_sum;
    final_side_t final_side;

    always_comb begin
      final_side_in.add  = carry[CarryStages].add && !c_side.overflow;
      final_side_in.sum  = c_side.sum;
      final_side_in.comp = new_comp;
    end

    ion_fp32_add #(
        .side_t(final_side_t)
    ) u_add_lo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (c_valid),
        .a        (c_sum),
        .b        (carry[CarryStages].remainder),
        .in_side  (final_side_in),
        .out_valid(final_valid),
        .sum      (final_sum),
        .out_side (final_side)
    );

    assign word_valid_o = final_valid;
    assign word_o       = {final_side.add ? final_sum : final_side.comp, final_side.sum};
  end else begin : gen_no_remainder
    assign word_valid_o = c_valid;
    assign word_o       = {new_comp, c_side.sum};
  end

  // Assertions
  ion_accum_lane_product_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid == op_valid_i)
  else $error("ion_accum_lane: product and stored pair are not aligned");

  ion_accum_lane_product_side :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> product_side)
  else $error("ion_accum_lane: product lost its valid flag");

  ion_accum_lane_step_known :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_i |-> !$isunknown(
      {op_first_i, op_max_i, op_q8_weighted_i}
  ))
  else $error("ion_accum_lane: unknown step control");

  if (!Cfg.quant) begin : gen_bf16_only
    ion_accum_lane_no_q8 :
    assert property (@(posedge clk) disable iff (!rst_n) op_valid_i |-> !op_q8_weighted_i)
    else $error("ion_accum_lane: Q8 row in a build without Q8 tables");
  end

endmodule
