// Merge tree

module ion_merge_tree
  import ion_pkg::*;
  import ion_merge_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  ion_step_t                     slot_i,
    input  logic      [BankWordWidth-1:0] data_i,
    output logic                          res_valid_o,
    output logic      [  ResultWidth-1:0] res_o
);

  // Fill levels and side outputs that nothing uses stay unconnected
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [31:0] word_t;
  typedef logic [BankWordWidth-1:0] pairs_t;

  localparam word_t SignBit = 32'h8000_0000;
  // A lane's pair holds its sum word, then its compensation word
  localparam int unsigned PairWords = 2;

  // Operation in flight through the node lanes
  typedef struct packed {
    logic      valid;
    ion_dest_e dest;
    logic      normalize;
    logic      max_mode;
  } tag_t;

  if (Cfg.lanes != Lanes || Cfg.partials != Partials) begin : gen_cfg_check
    $error("ion_merge_tree: configuration does not match the package sizes");
  end

  // The beat schedules count on this node latency
  if (NodeLatency != 13) begin : gen_latency_check
    $error("ion_merge_tree: beat schedules are laid out for a node latency of 13");
  end

  function automatic word_t plus_zero(word_t value);
    return (value == SignBit) ? '0 : value;
  endfunction

  // Replace -0 by +0 in every sum and compensation, as a pass-through node does
  function automatic pairs_t pass_pairs(pairs_t pairs);
    pairs_t passed;
    for (int unsigned word = 0; word < 2 * Lanes; word++) begin
      passed[word*32+:32] = plus_zero(pairs[word*32+:32]);
    end
    return passed;
  endfunction

  // Read data register
  ion_step_t step;
  pairs_t    read_pairs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_i.read.valid) begin
      read_pairs <= slot_i.read.normalize ? pass_pairs(data_i) : data_i;
    end
  end

  // Decode the operand selects a cycle ahead, one copy per word of a lane
  // Each select reaches 64 bits of every lane, so a shared decode would sit
  // behind a wide buffer tree in front of the node's compare. The copies are
  // kept apart so that synthesis does not join them again.
  typedef struct packed {
    logic node;
    logic root;
    logic pair;
    logic leaf;
  } left_sel_t;

  typedef struct packed {
    logic node;
    logic root;
    logic read;
  } right_sel_t;

  localparam left_sel_t LeftSelReset = '{node: 1'b0, root: 1'b0, pair: 1'b0, leaf: 1'b1};
  localparam right_sel_t RightSelReset = '{node: 1'b0, root: 1'b0, read: 1'b1};

  function automatic left_sel_t decode_left(ion_left_e left);
    decode_left.leaf = (left == LeftLeaf);
    decode_left.pair = (left == LeftPair);
    decode_left.root = (left == LeftRoot);
    decode_left.node = (left == LeftNode);
  endfunction

  function automatic right_sel_t decode_right(ion_right_e right);
    decode_right.read = (right == RightRead);
    decode_right.root = (right == RightRoot);
    decode_right.node = (right != RightRead) && (right != RightRoot);
  endfunction

  left_sel_t  left_sel_next;
  right_sel_t right_sel_next;
  left_sel_t  left_sel       [Lanes][PairWords];
  right_sel_t right_sel      [Lanes][PairWords];

  assign left_sel_next  = decode_left(slot_i.issue.left);
  assign right_sel_next = decode_right(slot_i.issue.right);

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned word = 0; word < PairWords; word++) begin
          left_sel[lane][word]  <= LeftSelReset;
          right_sel[lane][word] <= RightSelReset;
        end
      end
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned word = 0; word < PairWords; word++) begin
          left_sel[lane][word]  <= left_sel_next;
          right_sel[lane][word] <= right_sel_next;
        end
      end
    end
  end

  // Hold the left partial of a leaf
  pairs_t leaf_pairs;

  always_ff @(posedge clk) begin
    if (step.read.valid && step.read.to_leaf) begin
      leaf_pairs <= read_pairs;
    end
  end

  // Node lanes
  // Every issue has both inputs. A merged bag uses partials 0 up to its size
  // less one, and a partial without a partner passes its leaf as a normalized
  // read, so no issued node lacks an input.
  tag_t tag_pipe[NodeLatency];
  tag_t emerging;
  tag_t issue_tag;
  logic issue_valid;
  pairs_t issue_left;
  pairs_t issue_right;
  pairs_t node_pairs;
  logic [Lanes-1:0] node_valid;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_node
    localparam int unsigned Base = lane * LaneWordWidth;

    ion_merge_node u_node (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issue_valid),
        .in_max   (issue_tag.max_mode),
        .left_s   (issue_left[Base+:32]),
        .left_c   (issue_left[Base+32+:32]),
        .right_s  (issue_right[Base+:32]),
        .right_c  (issue_right[Base+32+:32]),
        .out_valid(node_valid[lane]),
        .out_s    (node_pairs[Base+:32]),
        .out_c    (node_pairs[Base+32+:32])
    );
  end

  // Track each operation beside the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < NodeLatency; stage++) begin
        tag_pipe[stage] <= '0;
      end
    end else begin
      tag_pipe[0] <= issue_tag;
      for (int unsigned stage = 1; stage < NodeLatency; stage++) begin
        tag_pipe[stage] <= tag_pipe[stage-1];
      end
    end
  end

  assign emerging = tag_pipe[NodeLatency-1];

  // Route each node result to its hold or to the final addition
  logic emerging_top;
  logic pair_load;
  logic root_left_load;
  logic root_right_load;

  assign emerging_top = emerging.valid && (emerging.dest == DestTop);
  assign pair_load = emerging.valid && (emerging.dest == DestPair);
  assign root_left_load = emerging.valid && (emerging.dest == DestRootLeft);
  assign root_right_load = emerging.valid && (emerging.dest == DestRootRight);

  // Hold registers of the pair and root nodes
  pairs_t pair_pairs;
  pairs_t root_left_pairs;
  pairs_t root_right_pairs;

  always_ff @(posedge clk) begin
    if (pair_load) begin
      pair_pairs <= node_pairs;
    end
    if (root_left_load) begin
      root_left_pairs <= node_pairs;
    end
    if (root_right_load) begin
      root_right_pairs <= emerging.normalize ? pass_pairs(node_pairs) : node_pairs;
    end
  end

  // Issue the node that the schedule names for this cycle
  for (genvar word = 0; word < 2 * Lanes; word++) begin : gen_issue
    localparam int unsigned Lane = word / PairWords;
    localparam int unsigned Half = word % PairWords;
    localparam int unsigned Base = word * 32;

    assign issue_left[Base+:32] =
        ({32{left_sel[Lane][Half].leaf}} & leaf_pairs[Base+:32]) |
        ({32{left_sel[Lane][Half].pair}} & pair_pairs[Base+:32]) |
        ({32{left_sel[Lane][Half].root}} & root_left_pairs[Base+:32]) |
        ({32{left_sel[Lane][Half].node}} & node_pairs[Base+:32]);
    assign issue_right[Base+:32] =
        ({32{right_sel[Lane][Half].read}} & read_pairs[Base+:32]) |
        ({32{right_sel[Lane][Half].root}} & root_right_pairs[Base+:32]) |
        ({32{right_sel[Lane][Half].node}} & node_pairs[Base+:32]);
  end

  always_comb begin
    issue_tag           = '0;
    issue_tag.valid     = step.issue.valid;
    issue_tag.dest      = step.issue.dest;
    issue_tag.normalize = step.issue.normalize;
    issue_tag.max_mode  = step.issue.max_mode;
  end

  assign issue_valid = issue_tag.valid;

  // Top values go to the final addition
  // A beat of up to four partials passes the root, and a lone partial
  // passes every level, so their top values are normalized as a pass does.
  logic   top_valid;
  logic   top_from_read;
  logic   top_max;
  logic   top_normalize;
  pairs_t top_pairs;

  assign top_from_read = step.read.valid && step.read.to_top;
  assign top_valid = top_from_read || emerging_top;
  assign top_max = top_from_read ? step.read.max_mode : emerging.max_mode;
  assign top_normalize = top_from_read ? step.read.normalize : emerging.normalize;
  assign top_pairs = top_from_read ? read_pairs : node_pairs;

  // Final addition, s + c, or s + (-0) in max mode, which returns s unchanged
  // The operands are registered first, because the top select fans out to
  // every lane and would otherwise sit in front of the adder's alignment.
  logic             final_in_valid;
  logic [Lanes-1:0] final_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_in_valid <= 1'b0;
    end else begin
      final_in_valid <= top_valid;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_final
    localparam int unsigned Base = lane * LaneWordWidth;
    word_t top_s;
    word_t top_c;
    word_t final_a;
    word_t final_b;

    assign top_s = top_pairs[Base+:32];
    assign top_c = top_pairs[Base+32+:32];

    always_ff @(posedge clk) begin
      if (top_valid) begin
        final_a <= top_normalize ? plus_zero(top_s) : top_s;
        final_b <= top_max ? SignBit : (top_normalize ? plus_zero(top_c) : top_c);
      end
    end

    ion_fp32_add #(
        .side_t(logic)
    ) u_add_final (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (final_in_valid),
        .a        (final_a),
        .b        (final_b),
        .in_side  (1'b0),
        .out_valid(final_valid[lane]),
        .sum      (res_o[lane*32+:32]),
        .out_side ()
    );
  end

  assign res_valid_o = final_valid[0];

  // Assertions
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Every operand that an issue names is there in its cycle
  ion_merge_tree_read_operand :
  assert property (step.issue.valid && (step.issue.right == RightRead) |-> step.read.valid)
  else $error("ion_merge_tree: node issue without its read");

  ion_merge_tree_node_operand :
  assert property (step.issue.valid &&
    ((step.issue.left == LeftNode) || (step.issue.right == RightNode)) |->
    emerging.valid && (emerging.dest == DestNone))
  else $error("ion_merge_tree: node issue without its node result");

  ion_merge_tree_result_used :
  assert property (emerging.valid && (emerging.dest == DestNone) |->
    step.issue.valid && ((step.issue.left == LeftNode) || (step.issue.right == RightNode)))
  else $error("ion_merge_tree: node result dropped");

  ion_merge_tree_one_top :
  assert property (!(top_from_read && emerging_top))
  else $error("ion_merge_tree: two top values in one cycle");

  ion_merge_tree_tags_aligned :
  assert property (node_valid == {Lanes{emerging.valid}})
  else $error("ion_merge_tree: node lanes out of step with their tags");

  ion_merge_tree_lanes_aligned :
  assert property (final_valid == {Lanes{final_valid[0]}})
  else $error("ion_merge_tree: final adders out of step");

  // Every lane copy of the operand selects follows the schedule
  for (genvar word = 0; word < 2 * Lanes; word++) begin : gen_sel_check
    ion_merge_tree_left_select :
    assert property (left_sel[word/PairWords][word%PairWords] == decode_left(step.issue.left))
    else $error("ion_merge_tree: left select of word %0d out of step", word);

    ion_merge_tree_right_select :
    assert property (right_sel[word/PairWords][word%PairWords] == decode_right(step.issue.right))
    else $error("ion_merge_tree: right select of word %0d out of step", word);
  end

  // Each hold is written once and read once, and never written while full
  logic [HoldCount-1:0] hold_load;
  logic [HoldCount-1:0] hold_use;
  logic [HoldCount-1:0] hold_full;

  assign hold_load = {
    root_right_load, root_left_load, pair_load, step.read.valid && step.read.to_leaf
  };
  assign hold_use = {
    step.issue.valid && (step.issue.right == RightRoot),
    step.issue.valid && (step.issue.left == LeftRoot),
    step.issue.valid && (step.issue.left == LeftPair),
    step.issue.valid && (step.issue.left == LeftLeaf)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_full <= '0;
    end else begin
      hold_full <= hold_load | (hold_full & ~hold_use);
    end
  end

  ion_merge_tree_hold_used :
  assert property ((hold_use & ~hold_full) == '0)
  else $error("ion_merge_tree: issue from an empty hold register");

  ion_merge_tree_hold_kept :
  assert property ((hold_load & hold_full & ~hold_use) == '0)
  else $error("ion_merge_tree: hold register overwritten before its issue");

endmodule
