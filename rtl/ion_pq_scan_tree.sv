// PQ scanner sum tree

module ion_pq_scan_tree
  import ion_pq_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic    [ LutBanks-1:0][31:0] in_leaves,
    input  pq_sub_e                       in_sub,
    input  side_t                         in_side,
    output logic                          out_valid,
    output logic    [ItemSlots-1:0][31:0] out_scores,
    output side_t                         out_side
);

  // Side outputs of all but the first adder of a level are unused
  /* verilator lint_off PINCONNECTEMPTY */

  // Item i of a beat with M subspaces is the sum of leaves i * M onwards,
  // which is node i of level log2(M). Levels 3 and 4 are carried beside the
  // later levels so that every item leaves after level 5.
  localparam int unsigned Levels = 5;
  localparam int unsigned FirstTap = 3;

  typedef logic [31:0] word_t;
  typedef word_t [ItemSlots-1:0] scores_t;

  typedef struct packed {
    side_t   side;
    pq_sub_e sub;
  } ctl_t;

  typedef struct packed {
    ctl_t    ctl;
    scores_t scores;
  } pass_t;

  // Levels 1 to 3
  logic  [  Levels:0][LutBanks/2-1:0] level_valid;
  word_t [  Levels:0][  LutBanks-1:0] level_sum;
  ctl_t  [FirstTap:0]                 level_ctl;

  assign level_valid[0] = {(LutBanks / 2) {in_valid}};
  assign level_sum[0]   = in_leaves;
  assign level_ctl[0]   = '{side: in_side, sub: in_sub};

  for (genvar level = 1; level <= FirstTap; level++) begin : gen_level
    localparam int unsigned Nodes = LutBanks >> level;

    for (genvar node = 0; node < Nodes; node++) begin : gen_node
      if (node == 0) begin : gen_carry
        ion_fp32_add #(
            .side_t(ctl_t)
        ) u_add (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (level_valid[level-1][0]),
            .a        (level_sum[level-1][2*node]),
            .b        (level_sum[level-1][2*node+1]),
            .in_side  (level_ctl[level-1]),
            .out_valid(level_valid[level][node]),
            .sum      (level_sum[level][node]),
            .out_side (level_ctl[level])
        );
      end else begin : gen_plain
        ion_fp32_add #(
            .side_t(logic)
        ) u_add (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (level_valid[level-1][0]),
            .a        (level_sum[level-1][2*node]),
            .b        (level_sum[level-1][2*node+1]),
            .in_side  (1'b0),
            .out_valid(level_valid[level][node]),
            .sum      (level_sum[level][node]),
            .out_side ()
        );
      end
    end

    // Tie off the nodes past this level's count
    if (Nodes < LutBanks / 2) begin : gen_valid_tie
      assign level_valid[level][LutBanks/2-1:Nodes] = '0;
    end
    assign level_sum[level][LutBanks-1:Nodes] = '0;
  end

  // Level 4
  pass_t pass_3;
  pass_t pass_4;

  assign pass_3.ctl    = level_ctl[FirstTap];
  assign pass_3.scores = level_sum[FirstTap][ItemSlots-1:0];

  ion_fp32_add #(
      .side_t(pass_t)
  ) u_add_4_0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (level_valid[3][0]),
      .a        (level_sum[3][0]),
      .b        (level_sum[3][1]),
      .in_side  (pass_3),
      .out_valid(level_valid[4][0]),
      .sum      (level_sum[4][0]),
      .out_side (pass_4)
  );

  ion_fp32_add #(
      .side_t(logic)
  ) u_add_4_1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (level_valid[3][0]),
      .a        (level_sum[3][2]),
      .b        (level_sum[3][3]),
      .in_side  (1'b0),
      .out_valid(level_valid[4][1]),
      .sum      (level_sum[4][1]),
      .out_side ()
  );

  assign level_valid[4][LutBanks/2-1:2] = '0;
  assign level_sum[4][LutBanks-1:2]     = '0;

  // Take level 4 for M = 16 and M = 32
  scores_t scores_4;

  always_comb begin
    scores_4 = pass_4.scores;
    if (pass_4.ctl.sub != Sub8) begin
      scores_4[0] = level_sum[4][0];
      scores_4[1] = level_sum[4][1];
    end
  end

  // Level 5
  pass_t pass_4_out;
  pass_t pass_5;

  assign pass_4_out.ctl    = pass_4.ctl;
  assign pass_4_out.scores = scores_4;

  ion_fp32_add #(
      .side_t(pass_t)
  ) u_add_5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (level_valid[4][0]),
      .a        (level_sum[4][0]),
      .b        (level_sum[4][1]),
      .in_side  (pass_4_out),
      .out_valid(level_valid[5][0]),
      .sum      (level_sum[5][0]),
      .out_side (pass_5)
  );

  assign level_valid[5][LutBanks/2-1:1] = '0;
  assign level_sum[5][LutBanks-1:1]     = '0;

  // Take level 5 for M = 32
  always_comb begin
    out_scores = pass_5.scores;
    if (pass_5.ctl.sub == Sub32) begin
      out_scores[0] = level_sum[5][0];
    end
  end

  assign out_valid = level_valid[5][0];
  assign out_side  = pass_5.ctl.side;

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_scan_tree_level_valids :
  assert property ((level_valid[1] == {(LutBanks / 2) {level_valid[1][0]}})
                   && (level_valid[2][7:0] == {8{level_valid[2][0]}})
                   && (level_valid[3][3:0] == {4{level_valid[3][0]}})
                   && (level_valid[4][1:0] == {2{level_valid[4][0]}}))
  else $error("ion_pq_scan_tree: adders of one level out of step");

  ion_pq_scan_tree_sub_legal :
  assert property (in_valid |-> (in_sub != 2'd3))
  else $error("ion_pq_scan_tree: subspace count out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
