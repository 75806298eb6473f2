// Ionia-EMB Q8 coverage

module ion_cov_q
  import ion_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Parts of a Q8 row read
  typedef enum logic [1:0] {
    PartWhole  = 2'd0,
    PartFirst  = 2'd1,
    PartSecond = 2'd2
  } ion_part_e;

  // Rows entering the dequantizer
  // These points watch the design's own units, so they name its instances. A
  // netlist has no such hierarchy, and this monitor is built only in build Q.
  logic     rel_fire;
  ion_rel_t rel;
  logic     meta_beat;

  assign rel_fire = tb_ion_top.dut.rel_valid && tb_ion_top.dut.rel_ready;
  assign rel = tb_ion_top.dut.rel;
  assign meta_beat = rel_fire && (rel.tok.kind == TokRow) && rel.tok.q8 &&
                     (rel.beat == RowBeatWidth'(rel.tok.row_beats >> 1));

  ion_q8_row_mod32_0 :
  cover property (@(posedge clk) disable iff (!rst_n) meta_beat && !rel.tok.row_beats[0]);

  ion_q8_row_mod32_16 :
  cover property (@(posedge clk) disable iff (!rst_n) meta_beat && rel.tok.row_beats[0]);

  // Bags of Q8 tables leaving the accumulator
  logic     bag_fire;
  ion_bag_t bag;
  ion_job_t bag_job;

  assign bag_fire = tb_ion_top.dut.bag_valid && tb_ion_top.dut.bag_ready;
  assign bag = tb_ion_top.dut.bag;
  assign bag_job = tb_ion_top.dut.job_table[bag.job];

  ion_mode_e q8_mode;
  ion_fmt_e  q8_fmt;

  covergroup ion_cg_q8_bag;
    cp_mode: coverpoint q8_mode {
      bins sum = {ModeSum};
      bins weighted = {ModeWeighted};
      bins max = {ModeMax};
    }
    cp_fmt: coverpoint q8_fmt {bins fp32 = {FmtFp32}; bins bf16 = {FmtBf16};}
    x_mode_fmt: cross cp_mode, cp_fmt;
  endgroup

  ion_cg_q8_bag cg_q8_bag = new();

  // Sample bags that took at least one row
  always @(posedge clk) begin
    if (rst_n && bag_fire && !bag.job_end && !bag.discard && (bag.used != '0) &&
        bag_job.tbl_q8) begin
      q8_mode = bag_job.mode;
      q8_fmt  = bag_job.fmt;
      cg_q8_bag.sample();
    end
  end

  // Split Q8 rows at the reorder buffer
  // Tags are taken in order, so a split row's second part holds the tag after
  // its first part's. The kind of each tag is recorded at issue.
  localparam int unsigned Tags = NumTags;

  typedef logic [TagWidth-1:0] tag_t;

  logic         issue;
  ion_row_req_t req;
  tag_t         issue_tag;
  logic         issue_split;
  logic         r_fire;
  tag_t         r_tag;
  logic         r_last;
  logic         r_err;
  ion_part_e    part         [Tags];
  logic         second_done  [Tags];
  logic         first_last_before;
  logic         first_last_after;
  logic         first_err;
  logic         second_err;

  assign issue = tb_ion_top.dut.u_rob.issue;
  assign req = tb_ion_top.dut.u_rob.req_i;
  assign issue_tag = tb_ion_top.dut.u_rob.next_tag_q;
  assign issue_split = req.tok.q8 && (req.tok.beat_base == '0) &&
                       (RowBeatWidth'(req.beats - 1) != RowBeatWidth'(req.tok.row_beats >> 1));
  assign r_fire = tb_ion_top.dut.u_rob.row_r_valid_i;
  assign r_tag = tb_ion_top.dut.u_rob.r_tag;
  assign r_last = tb_ion_top.dut.u_rob.r_last;
  assign r_err = tb_ion_top.dut.u_rob.r_err;

  // Record each tag's part, and whether a first part's second part has ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        part[tag] <= PartWhole;
        second_done[tag] <= 1'b0;
      end
    end else begin
      if (issue) begin
        if (issue_split) part[issue_tag] <= PartFirst;
        else if (req.tok.q8 && (req.tok.beat_base != '0)) part[issue_tag] <= PartSecond;
        else part[issue_tag] <= PartWhole;
        second_done[issue_tag] <= 1'b0;
      end
      if (r_fire && r_last && (part[r_tag] == PartSecond)) second_done[tag_t'(r_tag - 1)] <= 1'b1;
    end
  end

  assign first_last_before = r_fire && r_last && (part[r_tag] == PartFirst) && !second_done[r_tag];
  assign first_last_after = r_fire && r_last && (part[r_tag] == PartFirst) && second_done[r_tag];
  assign first_err = r_fire && r_err && (part[r_tag] == PartFirst);
  assign second_err = r_fire && r_err && (part[r_tag] == PartSecond);

  ion_q8_split_first_ends_first :
  cover property (@(posedge clk) disable iff (!rst_n) first_last_before);

  ion_q8_split_second_ends_first :
  cover property (@(posedge clk) disable iff (!rst_n) first_last_after);

  ion_q8_split_first_part_error :
  cover property (@(posedge clk) disable iff (!rst_n) first_err);

  ion_q8_split_second_part_error :
  cover property (@(posedge clk) disable iff (!rst_n) second_err);

  // Remainders of Q8 weighted products in the accumulator lanes
  logic [Lanes-1:0] remainder_nonzero;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    assign remainder_nonzero[lane] =
        tb_ion_top.dut.u_accum.gen_lane[lane].u_lane.gen_quant_mul.u_mul.out_valid &&
        tb_ion_top.dut.u_accum.gen_lane[lane].u_lane.op_q8_weighted_i &&
        (tb_ion_top.dut.u_accum.gen_lane[lane].u_lane.gen_quant_mul.u_mul.rem[30:0] != '0);
  end

  ion_q8_remainder_nonzero :
  cover property (@(posedge clk) disable iff (!rst_n) remainder_nonzero != '0);

  // Accumulator hazard wait and dequantizer input queue full
  ion_q_accum_hazard_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    tb_ion_top.dut.u_accum.entry_valid && tb_ion_top.dut.u_accum.hazard);

  ion_q_dequant_in_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    tb_ion_top.dut.gen_dequant.u_dequant.u_in_queue.count ==
    tb_ion_top.dut.gen_dequant.u_dequant.InDepth);

endmodule
