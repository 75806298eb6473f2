// Merge tree

module ion_merge_tree
  import ion_pkg::*;
  import ion_merge_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  ion_slot_t                     slot_i,
    input  logic      [BankWordWidth-1:0] data_i,
    output logic                          res_valid_o,
    output logic      [  ResultWidth-1:0] res_o
);

  // Fill levels and side outputs that nothing uses stay unconnected
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [31:0] word_t;
  typedef logic [BankWordWidth-1:0] pairs_t;

  localparam word_t SignBit = 32'h8000_0000;
  localparam int unsigned PosWidth = 2;

  // Operation in flight through the node lanes
  typedef struct packed {
    logic                valid;
    ion_level_e          level;
    logic [PosWidth-1:0] pos;
    ion_unit_e           unit;
    logic                max_mode;
    logic                present;
  } tag_t;

  if (Cfg.lanes != Lanes || Cfg.partials != Partials) begin : gen_cfg_check
    $error("ion_merge_tree: configuration does not match the package sizes");
  end

  // The leaf, pair and root issues of one period must use distinct cycles
  function automatic logic [SlotCount-1:0] issue_slots(int unsigned level);
    logic [SlotCount-1:0] slots;
    slots = '0;
    if (level == 0) begin
      for (int unsigned leaf = 0; leaf < SlotCount / 2; leaf++) begin
        slots[(2*leaf+1+ReadLatency)%SlotCount] = 1'b1;
      end
    end else if (level == 1) begin
      for (int unsigned pair = 0; pair < SlotCount / 4; pair++) begin
        slots[(4*pair+3+ReadLatency+NodeLatency)%SlotCount] = 1'b1;
      end
    end else begin
      slots[(SlotCount+ReadLatency+2*NodeLatency)%SlotCount] = 1'b1;
    end
    return slots;
  endfunction

  if (((issue_slots(
          0
      ) & issue_slots(
          1
      )) != '0) || ((issue_slots(
          0
      ) & issue_slots(
          2
      )) != '0) || ((issue_slots(
          1
      ) & issue_slots(
          2
      )) != '0)) begin : gen_slot_check
    $error("ion_merge_tree: node latency %0d makes issue slots collide", NodeLatency);
  end

  function automatic logic is_top(ion_level_e level, ion_unit_e unit);
    case (level)
      LevelLeaf: return unit == Unit2;
      LevelPair: return unit == Unit4;
      default:   return 1'b1;
    endcase
  endfunction

  function automatic word_t plus_zero(word_t value);
    return (value == SignBit) ? '0 : value;
  endfunction

  // Read data register
  ion_slot_t read_slot;
  pairs_t    read_pairs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot <= '0;
    end else begin
      read_slot <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_i.valid && slot_i.present) begin
      read_pairs <= data_i;
    end
  end

  // Hold the left partial of a leaf
  logic   leaf_left;
  logic   leaf_right;
  logic   leaf_present;
  pairs_t leaf_pairs;

  assign leaf_left  = read_slot.valid && (read_slot.unit != Unit1) && !read_slot.slot[0];
  assign leaf_right = read_slot.valid && (read_slot.unit != Unit1) && read_slot.slot[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_present <= 1'b0;
    end else if (leaf_left) begin
      leaf_present <= read_slot.present;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_left && read_slot.present) begin
      leaf_pairs <= read_pairs;
    end
  end

  // Node lanes
  tag_t tag_pipe[NodeLatency];
  tag_t emerging;
  tag_t issue_tag;
  logic issue_valid;
  pairs_t issue_left;
  pairs_t issue_right;
  logic issue_left_present;
  logic issue_right_present;
  pairs_t node_pairs;
  logic [Lanes-1:0] node_valid;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_node
    localparam int unsigned Base = lane * LaneWordWidth;

    ion_merge_node u_node (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (issue_valid),
        .in_max       (issue_tag.max_mode),
        .left_present (issue_left_present),
        .right_present(issue_right_present),
        .left_s       (issue_left[Base+:32]),
        .left_c       (issue_left[Base+32+:32]),
        .right_s      (issue_right[Base+:32]),
        .right_c      (issue_right[Base+32+:32]),
        .out_valid    (node_valid[lane]),
        .out_s        (node_pairs[Base+:32]),
        .out_c        (node_pairs[Base+32+:32])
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

  // Route each result that is not a top value up the tree
  logic emerging_top;
  logic pair_left;
  logic pair_right;
  logic root_left_load;
  logic root_right_load;

  assign emerging_top = emerging.valid && is_top(emerging.level, emerging.unit);
  assign pair_left = emerging.valid && !emerging_top && (emerging.level == LevelLeaf) &&
      !emerging.pos[0];
  assign pair_right = emerging.valid && !emerging_top && (emerging.level == LevelLeaf) &&
      emerging.pos[0];
  assign root_left_load = emerging.valid && !emerging_top && (emerging.level == LevelPair) &&
      !emerging.pos[0];
  assign root_right_load = emerging.valid && !emerging_top && (emerging.level == LevelPair) &&
      emerging.pos[0];

  // Hold registers of the pair and root nodes
  logic   pair_present;
  pairs_t pair_pairs;
  logic   root_left_present;
  logic   root_right_present;
  logic   root_pending;
  logic   root_max;
  pairs_t root_left_pairs;
  pairs_t root_right_pairs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_present       <= 1'b0;
      root_left_present  <= 1'b0;
      root_right_present <= 1'b0;
      root_pending       <= 1'b0;
      root_max           <= 1'b0;
    end else begin
      if (pair_left) begin
        pair_present <= emerging.present;
      end
      if (root_left_load) begin
        root_left_present <= emerging.present;
      end
      if (root_right_load) begin
        root_right_present <= emerging.present;
        root_max           <= emerging.max_mode;
      end
      root_pending <= root_right_load;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_left && emerging.present) begin
      pair_pairs <= node_pairs;
    end
    if (root_left_load && emerging.present) begin
      root_left_pairs <= node_pairs;
    end
    if (root_right_load && emerging.present) begin
      root_right_pairs <= node_pairs;
    end
  end

  // Issue at most one node a cycle
  always_comb begin
    issue_tag           = '0;
    issue_left          = root_left_pairs;
    issue_right         = root_right_pairs;
    issue_left_present  = root_left_present;
    issue_right_present = root_right_present;
    if (leaf_right) begin
      issue_tag.valid     = 1'b1;
      issue_tag.level     = LevelLeaf;
      issue_tag.pos       = read_slot.slot[SlotWidth-1:1];
      issue_tag.unit      = read_slot.unit;
      issue_tag.max_mode  = read_slot.max_mode;
      issue_left          = leaf_pairs;
      issue_right         = read_pairs;
      issue_left_present  = leaf_present;
      issue_right_present = read_slot.present;
    end else if (pair_right) begin
      issue_tag.valid     = 1'b1;
      issue_tag.level     = LevelPair;
      issue_tag.pos       = {1'b0, emerging.pos[1]};
      issue_tag.unit      = emerging.unit;
      issue_tag.max_mode  = emerging.max_mode;
      issue_left          = pair_pairs;
      issue_right         = node_pairs;
      issue_left_present  = pair_present;
      issue_right_present = emerging.present;
    end else if (root_pending) begin
      issue_tag.valid = 1'b1;
      issue_tag.level = LevelRoot;
      issue_tag.unit = Unit8;
      issue_tag.max_mode = root_max;
    end
    issue_tag.present = issue_tag.valid && (issue_left_present || issue_right_present);
  end

  assign issue_valid = issue_tag.valid;

  // Top values go to the final addition
  // Every node above a unit that is smaller than the whole tree has an absent
  // right input, so its value is normalized as a pass would do it.
  logic      top_valid;
  logic      top_from_read;
  ion_unit_e top_unit;
  logic      top_max;
  logic      top_normalize;
  pairs_t    top_pairs;

  assign top_from_read = read_slot.valid && (read_slot.unit == Unit1);
  assign top_valid = top_from_read || emerging_top;
  assign top_unit = top_from_read ? Unit1 : emerging.unit;
  assign top_max = top_from_read ? read_slot.max_mode : emerging.max_mode;
  assign top_normalize = !top_max && (top_unit != Unit8);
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

  ion_merge_tree_one_issue :
  assert property ($onehot0({leaf_right, pair_right, root_pending}))
  else $error("ion_merge_tree: two node issues in one cycle");

  ion_merge_tree_one_top :
  assert property (!(top_from_read && emerging_top))
  else $error("ion_merge_tree: two top values in one cycle");

  ion_merge_tree_top_present :
  assert property (emerging_top |-> emerging.present)
  else $error("ion_merge_tree: top value of a unit is absent");

  ion_merge_tree_read_present :
  assert property (top_from_read |-> read_slot.present)
  else $error("ion_merge_tree: single-slot unit without its partial");

  ion_merge_tree_tags_aligned :
  assert property (node_valid == {Lanes{emerging.valid}})
  else $error("ion_merge_tree: node lanes out of step with their tags");

  ion_merge_tree_lanes_aligned :
  assert property (final_valid == {Lanes{final_valid[0]}})
  else $error("ion_merge_tree: final adders out of step");

  // A pair's left result is consumed before the next one arrives
  ion_merge_tree_pair_order :
  assert property (pair_left |=> !pair_left until_with pair_right)
  else $error("ion_merge_tree: pair left input overwritten");

  ion_merge_tree_root_order :
  assert property (root_left_load |=> !root_left_load until_with root_right_load)
  else $error("ion_merge_tree: root left input overwritten");

endmodule
