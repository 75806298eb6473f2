// PQ lookup table sum tree

module ion_pq_lut_tree
  import ion_pq_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic  [  Lanes-1:0][31:0] in_terms,
    input  logic  [        2:0]       in_span,
    input  logic                      in_second,
    input  side_t                     in_side,
    output logic                      out_valid,
    output logic  [Lanes/2-1:0][31:0] out_entries,
    output side_t                     out_side
);

  // Side outputs of all but the first adder of a level are unused
  /* verilator lint_off PINCONNECTEMPTY */

  // An entry of 2^span terms is the tree's result after level span. Level 5
  // adds the sums of two beats for entries of 32 terms.
  localparam int unsigned EntrySlots = Lanes / 2;
  localparam int unsigned Levels = 5;
  localparam int unsigned SpanWidth = 3;
  localparam logic [SpanWidth-1:0] LongSpan = SpanWidth'(Levels);

  typedef logic [31:0] word_t;
  typedef word_t [EntrySlots-1:0] slots_t;

  typedef struct packed {
    side_t                side;
    logic [SpanWidth-1:0] span;
    logic                 second;
  } ctl_t;

  typedef struct packed {
    ctl_t   ctl;
    slots_t entries;
  } pass_t;

  // Level 1
  ctl_t ctl_in;
  ctl_t ctl_1;
  logic [EntrySlots-1:0] valid_1;
  slots_t sum_1;

  assign ctl_in.side   = in_side;
  assign ctl_in.span   = in_span;
  assign ctl_in.second = in_second;

  for (genvar node = 0; node < EntrySlots; node++) begin : gen_level_1
    if (node == 0) begin : gen_carry
      ion_fp32_add #(
          .side_t(ctl_t)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .a        (in_terms[2*node]),
          .b        (in_terms[2*node+1]),
          .in_side  (ctl_in),
          .out_valid(valid_1[node]),
          .sum      (sum_1[node]),
          .out_side (ctl_1)
      );
    end else begin : gen_plain
      ion_fp32_add #(
          .side_t(logic)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .a        (in_terms[2*node]),
          .b        (in_terms[2*node+1]),
          .in_side  (1'b0),
          .out_valid(valid_1[node]),
          .sum      (sum_1[node]),
          .out_side ()
      );
    end
  end

  // Level 2
  pass_t pass_1;
  pass_t pass_2;
  logic [EntrySlots/2-1:0] valid_2;
  word_t [EntrySlots/2-1:0] sum_2;
  slots_t entries_2;

  assign pass_1.ctl     = ctl_1;
  assign pass_1.entries = sum_1;

  for (genvar node = 0; node < EntrySlots / 2; node++) begin : gen_level_2
    if (node == 0) begin : gen_carry
      ion_fp32_add #(
          .side_t(pass_t)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_1[0]),
          .a        (sum_1[2*node]),
          .b        (sum_1[2*node+1]),
          .in_side  (pass_1),
          .out_valid(valid_2[node]),
          .sum      (sum_2[node]),
          .out_side (pass_2)
      );
    end else begin : gen_plain
      ion_fp32_add #(
          .side_t(logic)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_1[0]),
          .a        (sum_1[2*node]),
          .b        (sum_1[2*node+1]),
          .in_side  (1'b0),
          .out_valid(valid_2[node]),
          .sum      (sum_2[node]),
          .out_side ()
      );
    end
  end

  // Take the level's sums where entries span at least this level
  always_comb begin
    entries_2 = pass_2.entries;
    if (pass_2.ctl.span >= SpanWidth'(2)) begin
      for (int unsigned slot = 0; slot < EntrySlots / 2; slot++) begin
        entries_2[slot] = sum_2[slot];
      end
    end
  end

  // Level 3
  pass_t pass_2_out;
  pass_t pass_3;
  logic [EntrySlots/4-1:0] valid_3;
  word_t [EntrySlots/4-1:0] sum_3;
  slots_t entries_3;

  assign pass_2_out.ctl     = pass_2.ctl;
  assign pass_2_out.entries = entries_2;

  for (genvar node = 0; node < EntrySlots / 4; node++) begin : gen_level_3
    if (node == 0) begin : gen_carry
      ion_fp32_add #(
          .side_t(pass_t)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_2[0]),
          .a        (sum_2[2*node]),
          .b        (sum_2[2*node+1]),
          .in_side  (pass_2_out),
          .out_valid(valid_3[node]),
          .sum      (sum_3[node]),
          .out_side (pass_3)
      );
    end else begin : gen_plain
      ion_fp32_add #(
          .side_t(logic)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_2[0]),
          .a        (sum_2[2*node]),
          .b        (sum_2[2*node+1]),
          .in_side  (1'b0),
          .out_valid(valid_3[node]),
          .sum      (sum_3[node]),
          .out_side ()
      );
    end
  end

  always_comb begin
    entries_3 = pass_3.entries;
    if (pass_3.ctl.span >= SpanWidth'(3)) begin
      for (int unsigned slot = 0; slot < EntrySlots / 4; slot++) begin
        entries_3[slot] = sum_3[slot];
      end
    end
  end

  // Level 4
  pass_t  pass_3_out;
  pass_t  pass_4;
  logic   valid_4;
  word_t  sum_4;
  slots_t entries_4;

  assign pass_3_out.ctl     = pass_3.ctl;
  assign pass_3_out.entries = entries_3;

  ion_fp32_add #(
      .side_t(pass_t)
  ) u_add_4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_3[0]),
      .a        (sum_3[0]),
      .b        (sum_3[1]),
      .in_side  (pass_3_out),
      .out_valid(valid_4),
      .sum      (sum_4),
      .out_side (pass_4)
  );

  always_comb begin
    entries_4 = pass_4.entries;
    if (pass_4.ctl.span >= SpanWidth'(4)) begin
      entries_4[0] = sum_4;
    end
  end

  // Hold the first half of a 32-term entry
  // The second half is the next beat that reaches this level, because the
  // beats of one row arrive in order.
  word_t first_half;

  always_ff @(posedge clk) begin
    if (valid_4 && (pass_4.ctl.span == LongSpan) && !pass_4.ctl.second) begin
      first_half <= sum_4;
    end
  end

  // Level 5
  pass_t pass_4_out;
  pass_t pass_5;
  word_t sum_5;

  assign pass_4_out.ctl     = pass_4.ctl;
  assign pass_4_out.entries = entries_4;

  ion_fp32_add #(
      .side_t(pass_t)
  ) u_add_5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_4),
      .a        (first_half),
      .b        (sum_4),
      .in_side  (pass_4_out),
      .out_valid(out_valid),
      .sum      (sum_5),
      .out_side (pass_5)
  );

  always_comb begin
    out_entries = pass_5.entries;
    if (pass_5.ctl.span == LongSpan) begin
      out_entries[0] = sum_5;
    end
  end

  assign out_side = pass_5.ctl.side;

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Shadow of the first half's arrival, for checks only
  logic first_half_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_half_held_q <= 1'b0;
    end else if (valid_4 && (pass_4.ctl.span == LongSpan)) begin
      first_half_held_q <= !pass_4.ctl.second;
    end
  end

  ion_pq_lut_tree_level_valids :
  assert property ((valid_1 == {EntrySlots{valid_1[0]}}) && (valid_2 == {(EntrySlots / 2) {valid_2[0]}})
                   && (valid_3 == {(EntrySlots / 4) {valid_3[0]}}))
  else $error("ion_pq_lut_tree: adders of one level out of step");

  ion_pq_lut_tree_span_legal :
  assert property (in_valid |-> (in_span >= SpanWidth'(1)) && (in_span <= LongSpan)
                   && (!in_second || (in_span == LongSpan)))
  else $error("ion_pq_lut_tree: span %0d out of range", in_span);

  // A failed job may end after a first half, so only a second half is checked
  ion_pq_lut_tree_halves_paired :
  assert property (valid_4 && (pass_4.ctl.span == LongSpan) && pass_4.ctl.second |->
                   first_half_held_q)
  else $error("ion_pq_lut_tree: second half of a 32-term entry without its first");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
