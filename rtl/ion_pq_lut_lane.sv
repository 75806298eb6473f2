// PQ lookup table element lane

module ion_pq_lut_lane #(
    parameter type side_t = logic
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic         in_l2,
    input  logic  [15:0] in_factor,
    input  logic  [15:0] in_query,
    input  logic  [15:0] in_centroid,
    input  logic  [15:0] in_cross_centroid,
    input  side_t        in_side,
    output logic         out_valid,
    output logic  [31:0] term,
    output side_t        out_side
);

  import ion_pq_pkg::AddLatency;

  // The mul2 side output is unused, its valid is only checked
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [31:0] word_t;

  typedef struct packed {
    side_t side;
    logic  l2;
  } lane_side_t;

  // Multiply
  // The first multiplier forms q * c for inner product and c * c for L2, so
  // its factor is q or c by the metric. The second forms -2qc for L2 only.
  lane_side_t product_side_in;
  lane_side_t product_side;
  logic       product_valid;
  logic       doubled_valid;
  word_t      product;
  word_t      doubled;

  assign product_side_in.side = in_side;
  assign product_side_in.l2   = in_l2;

  ion_bf16_mul #(
      .side_t(lane_side_t)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (in_factor),
      .b        (in_centroid),
      .in_side  (product_side_in),
      .out_valid(product_valid),
      .prod     (product),
      .out_side (product_side)
  );

  ion_bf16_mul #(
      .side_t   (logic),
      .NegDouble(1'b1)
  ) u_mul2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (in_query),
      .b        (in_cross_centroid),
      .in_side  (1'b0),
      .out_valid(doubled_valid),
      .prod     (doubled),
      .out_side ()
  );

  // Add the L2 term
  logic       sum_valid;
  lane_side_t sum_side;
  word_t      sum;

  ion_fp32_add #(
      .side_t(lane_side_t)
  ) u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (product_valid),
      .a        (product),
      .b        (doubled),
      .in_side  (product_side),
      .out_valid(sum_valid),
      .sum      (sum),
      .out_side (sum_side)
  );

  // Delay the inner product to the adder's latency
  // Registers hold the product, so that a -0 product stays -0.
  word_t product_delay[AddLatency];

  always_ff @(posedge clk) begin
    product_delay[0] <= product;
    for (int unsigned stage = 1; stage < AddLatency; stage++) begin
      product_delay[stage] <= product_delay[stage-1];
    end
  end

  // Register the term
  // The metric select fans out to every bit of the term, so it is kept out
  // of the path into the first tree adder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    term     <= sum_side.l2 ? sum : product_delay[AddLatency-1];
    out_side <= sum_side.side;
  end

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_lut_lane_products_together :
  assert property (doubled_valid == product_valid)
  else $error("ion_pq_lut_lane: multipliers out of step");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
