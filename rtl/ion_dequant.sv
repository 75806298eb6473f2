// Dequantizer

module ion_dequant
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgQ
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     rel_valid_i,
    output logic     rel_ready_o,
    input  ion_rel_t rel_i,
    output logic     grp_valid_o,
    input  logic     grp_ready_i,
    output ion_grp_t grp_o
);

  localparam int unsigned NumLanes = Cfg.lanes;
  localparam int unsigned CodeWidth = 8;
  localparam int unsigned ElementWidth = 16;
  localparam int unsigned HalfWidth = DataWidth / 2;
  localparam int unsigned ScaleByte = 0;
  localparam int unsigned BiasByte = 4;
  // Scale and bias follow 16 codes in a last beat that also holds codes
  localparam int unsigned MetaCodesOffset = 16;

  // Beats waiting for their group slots
  localparam int unsigned InDepth = 4;

  // Every entry issued is owed a place in the output queue. A group that
  // leaves returns its credit in the next cycle, from a register, so that the
  // consumer's ready ends there and never reaches the issue. The queue
  // therefore has one place more than the stages from the operand register
  // to the adders' output, which keeps one group per cycle flowing while
  // results bypass an empty queue.
  localparam int unsigned OperandLatency = 1;
  localparam int unsigned InfoDepth = OperandLatency + WideMulLatency + AddLatency;
  localparam int unsigned OutDepth = InfoDepth + 1;
  localparam int unsigned CreditWidth = $clog2(OutDepth + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned InCountWidth = $clog2(InDepth + 1);

  // Arrays of flops stay under this size, and larger ones go to macros
  localparam int unsigned FlopArrayBits = 4096;

  typedef logic [RowBeatWidth-1:0] beat_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [ElementWidth-1:0] element_t;
  typedef logic [31:0] fp_t;
  typedef logic [GroupWidth/2-1:0] half_group_t;

  typedef enum logic [1:0] {
    EntryToken = 2'd0,
    EntryWide  = 2'd1,
    EntryCodes = 2'd2
  } entry_kind_e;

  // Input queue entry: a token, a bf16 beat, or the codes of one or two groups
  typedef struct packed {
    entry_kind_e          kind;
    logic                 pair;
    logic [DataWidth-1:0] data;
    fp_t                  scale;
    fp_t                  bias;
    beat_t                group;
    logic                 err;
    ion_tok_t             tok;
  } entry_t;

  // Output queue entry, without the upper half of the data
  // The data is queued in two halves, because a whole group times the depth
  // is past the size that one array of flops may hold.
  typedef struct packed {
    half_group_t data;
    beat_t       group;
    logic        err;
    ion_tok_t    tok;
  } out_entry_t;

  // Fields that travel beside the lanes
  typedef struct packed {
    entry_kind_e kind;
    fp_t         bias;
    beat_t       group;
    logic        err;
    ion_tok_t    tok;
  } info_t;

  // Widen a code to bf16, which holds it exactly
  function automatic element_t code_to_bf16(code_t code);
    element_t value;
    value = '0;
    for (int place = 0; place < CodeWidth; place++) begin
      if (code[place]) begin
        value = {1'b0, 8'(127 + place), (CodeWidth - 1)'(code << (CodeWidth - 1 - place))};
      end
    end
    return value;
  endfunction

  // Keep the input closed in reset and in the first cycle after it
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Classify the released beat
  // The last beat of a Q8 row is released first and holds the scale and
  // bias. When the row has an odd number of groups it also holds the codes of
  // the last group.
  logic   in_ready;
  logic   rel_fire;
  logic   is_row;
  logic   is_q8;
  beat_t  meta_beat;
  logic   odd_groups;
  logic   is_meta;
  logic   meta_only;
  fp_t    meta_scale;
  fp_t    meta_bias;
  logic   in_push;
  entry_t in_entry;

  assign rel_ready_o = running && in_ready;
  assign rel_fire = rel_valid_i && rel_ready_o;
  assign is_row = (rel_i.tok.kind == TokRow);
  assign is_q8 = is_row && rel_i.tok.q8;
  assign meta_beat = beat_t'(rel_i.tok.row_beats >> 1);
  assign odd_groups = rel_i.tok.row_beats[0];
  assign is_meta = is_q8 && (rel_i.beat == meta_beat);
  assign meta_only = is_meta && !odd_groups;
  assign meta_scale = odd_groups ? rel_i.data[(MetaCodesOffset+ScaleByte)*8+:32]
                                 : rel_i.data[ScaleByte*8+:32];
  assign meta_bias = odd_groups ? rel_i.data[(MetaCodesOffset+BiasByte)*8+:32]
                                : rel_i.data[BiasByte*8+:32];

  // A beat with scale and bias alone takes no queue entry and no group slot
  assign in_push = rel_fire && !meta_only;

  // Hold the scale, bias and error of the row in progress
  fp_t  row_scale;
  fp_t  row_bias;
  logic row_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_err <= 1'b0;
    end else if (rel_fire && is_meta) begin
      row_err <= rel_i.err;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_fire && is_meta) begin
      row_scale <= meta_scale;
      row_bias  <= meta_bias;
    end
  end

  // Form the queue entry
  // Tokens and bf16 beats take a zero scale and bias, and tokens zero data, so
  // that the lanes never work on unknown values.
  always_comb begin
    in_entry.data = is_row ? rel_i.data : '0;
    in_entry.tok  = rel_i.tok;
    in_entry.pair = is_q8 && !is_meta;
    if (!is_row) begin
      in_entry.kind = EntryToken;
    end else if (is_q8) begin
      in_entry.kind = EntryCodes;
    end else begin
      in_entry.kind = EntryWide;
    end
    if (is_meta) begin
      in_entry.scale = meta_scale;
      in_entry.bias  = meta_bias;
      in_entry.group = beat_t'(rel_i.tok.row_beats - 5'd1);
      in_entry.err   = rel_i.err;
    end else if (is_q8) begin
      in_entry.scale = row_scale;
      in_entry.bias  = row_bias;
      in_entry.group = {rel_i.beat[RowBeatWidth-2:0], 1'b0};
      in_entry.err   = rel_i.err || row_err;
    end else begin
      in_entry.scale = '0;
      in_entry.bias  = '0;
      in_entry.group = rel_i.beat;
      in_entry.err   = rel_i.err;
    end
  end

  // Input queue
  logic                      head_valid;
  logic                      head_pop;
  entry_t                    head;
  // The input queue's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [InCountWidth-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ion_fifo #(
      .data_t(entry_t),
      .Depth (InDepth)
  ) u_in_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_push),
      .in_ready (in_ready),
      .in_data  (in_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (in_count)
  );

  // Issue one group per cycle while the output queue has a place for it
  // A beat of two groups leaves the queue with its second group.
  credit_t credits;
  logic    credit_return;
  logic    half;
  logic    issue;
  logic    head_last;
  logic    grp_fire;

  assign issue     = head_valid && ((credits != '0) || credit_return);
  assign head_last = !head.pair || half;
  assign head_pop  = issue && head_last;
  assign grp_fire  = grp_valid_o && grp_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half          <= 1'b0;
      credits       <= credit_t'(OutDepth);
      credit_return <= 1'b0;
    end else begin
      if (issue) begin
        half <= !head_last;
      end
      credits       <= credits - credit_t'(issue) + credit_t'(credit_return);
      credit_return <= grp_fire;
    end
  end

  // Select the group's codes and widen them
  logic     [HalfWidth-1:0] codes;
  element_t                 lane_code[NumLanes];

  assign codes = half ? head.data[HalfWidth+:HalfWidth] : head.data[HalfWidth-1:0];

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_code
    assign lane_code[lane] = code_to_bf16(codes[lane*CodeWidth+:CodeWidth]);
  end

  // Collect the group's fields
  info_t issue_info;

  always_comb begin
    issue_info.kind  = head.kind;
    issue_info.bias  = head.bias;
    issue_info.group = head.group + beat_t'(half);
    issue_info.err   = head.err;
    issue_info.tok   = head.tok;
  end

  // Register the operands of the lanes
  // A bf16 element takes the place of the code, since its lane multiplies by
  // a zero scale and keeps the element that rides beside it.
  fp_t      operand_scale;
  element_t operand       [NumLanes];

  always_ff @(posedge clk) begin
    operand_scale <= head.scale;
    for (int lane = 0; lane < NumLanes; lane++) begin
      operand[lane] <= (head.kind == EntryWide) ? head.data[lane*ElementWidth+:ElementWidth] :
          lane_code[lane];
    end
  end

  // Carry the group's fields beside the lanes
  // They load in every cycle, so that ready drives no enable of theirs.
  logic  [InfoDepth-1:0] info_valid;
  info_t                 info       [InfoDepth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid <= '0;
    end else begin
      info_valid <= {info_valid[InfoDepth-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    info[0] <= issue_info;
    for (int stage = 1; stage < InfoDepth; stage++) begin
      info[stage] <= info[stage-1];
    end
  end

  // Dequantize in each lane: x = scale * q + bias
  // A bf16 element rides beside its lane and replaces the lane's result, so
  // that a NaN keeps its payload.
  logic     [  NumLanes-1:0] product_valid;
  logic     [  NumLanes-1:0] lane_valid;
  fp_t                       product        [NumLanes];
  fp_t                       product_rem    [NumLanes];
  element_t                  product_element[NumLanes];
  fp_t                       lane_sum       [NumLanes];
  element_t                  lane_element   [NumLanes];
  logic     [GroupWidth-1:0] out_data;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    ion_fp32_bf16_mul #(
        .side_t   (element_t),
        .Remainder(1'b0)
    ) u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (info_valid[OperandLatency-1]),
        .a        (operand_scale),
        .b        (operand[lane]),
        .in_side  (operand[lane]),
        .out_valid(product_valid[lane]),
        .prod     (product[lane]),
        .rem      (product_rem[lane]),
        .out_side (product_element[lane])
    );

    ion_fp32_add #(
        .side_t(element_t)
    ) u_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (product_valid[lane]),
        .a        (product[lane]),
        .b        (info[OperandLatency+WideMulLatency-1].bias),
        .in_side  (product_element[lane]),
        .out_valid(lane_valid[lane]),
        .sum      (lane_sum[lane]),
        .out_side (lane_element[lane])
    );

    assign out_data[lane*32+:32] = (info[InfoDepth-1].kind == EntryWide) ?
        {lane_element[lane], 16'h0000} : lane_sum[lane];
  end

  // Output queue
  // A result leaves at once while the queue is empty and the consumer is
  // ready, and waits in the queue otherwise.
  logic                            result_valid;
  ion_grp_t                        result;
  logic                            out_push;
  logic                            out_ready;
  logic                            queue_valid;
  out_entry_t                      queue_entry;
  out_entry_t                      result_entry;
  half_group_t                     queue_upper;
  logic                            upper_ready;
  logic                            upper_valid;
  ion_grp_t                        queue_head;
  logic        [OutCountWidth-1:0] out_count;
  // The upper half's queue keeps step with the other, so its level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [OutCountWidth-1:0] upper_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_valid = info_valid[InfoDepth-1];
  assign result.data  = out_data;
  assign result.group = info[InfoDepth-1].group;
  assign result.err   = info[InfoDepth-1].err;
  assign result.tok   = info[InfoDepth-1].tok;
  assign out_push     = result_valid && (queue_valid || !grp_ready_i);

  always_comb begin
    result_entry.data  = result.data[GroupWidth/2-1:0];
    result_entry.group = result.group;
    result_entry.err   = result.err;
    result_entry.tok   = result.tok;
  end

  ion_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (result_entry),
      .out_valid(queue_valid),
      .out_ready(grp_ready_i),
      .out_data (queue_entry),
      .count    (out_count)
  );

  ion_fifo #(
      .data_t(half_group_t),
      .Depth (OutDepth)
  ) u_out_upper_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (upper_ready),
      .in_data  (result.data[GroupWidth-1:GroupWidth/2]),
      .out_valid(upper_valid),
      .out_ready(grp_ready_i),
      .out_data (queue_upper),
      .count    (upper_count)
  );

  always_comb begin
    queue_head.data  = {queue_upper, queue_entry.data};
    queue_head.group = queue_entry.group;
    queue_head.err   = queue_entry.err;
    queue_head.tok   = queue_entry.tok;
  end

  assign grp_valid_o = queue_valid || result_valid;
  assign grp_o       = queue_valid ? queue_head : result;

  // Assertions

  if (NumLanes != Lanes || !Cfg.quant) begin : gen_cfg_check
    $error("ion_dequant: configuration does not match the package widths");
  end

  if (OutDepth * $bits(out_entry_t) >= FlopArrayBits) begin : gen_queue_check
    $error("ion_dequant: output queue of %0d groups is too large for flops", OutDepth);
  end

`ifndef SYNTHESIS
  // Shadow state, for checks only
  localparam int unsigned ShadowDepth = 32;
  localparam int unsigned ShadowWidth = $clog2(ShadowDepth);
  localparam int unsigned GroupCountWidth = RowBeatWidth + 1;

  typedef logic [ShadowWidth-1:0] shadow_t;
  typedef logic [GroupCountWidth-1:0] group_count_t;

  logic         in_row_open;
  beat_t        in_row_next;
  beat_t        in_row_beats;
  group_count_t out_row_count;
  logic         out_is_q8;
  group_count_t out_row_groups;
  beat_t        out_group_expected;
  ion_tok_t     token_shadow       [ShadowDepth];
  shadow_t      token_write;
  shadow_t      token_read;
  logic         token_in;
  logic         token_out;
  int unsigned  inflight;

  // Follow the Q8 rows that enter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_row_open  <= 1'b0;
      in_row_next  <= '0;
      in_row_beats <= '0;
    end else if (rel_fire && is_q8) begin
      if (is_meta) begin
        in_row_open  <= (meta_beat != '0);
        in_row_next  <= '0;
        in_row_beats <= meta_beat;
      end else begin
        in_row_open <= (in_row_next + beat_t'(1) != in_row_beats);
        in_row_next <= in_row_next + beat_t'(1);
      end
    end
  end

  // Count the groups of each Q8 row that leave
  assign out_is_q8 = (grp_o.tok.kind == TokRow) && grp_o.tok.q8;
  assign out_row_groups = group_count_t'(grp_o.tok.row_beats);

  always_comb begin
    if (!out_row_groups[0]) begin
      out_group_expected = beat_t'(out_row_count);
    end else if (out_row_count == '0) begin
      out_group_expected = beat_t'(out_row_groups - group_count_t'(1));
    end else begin
      out_group_expected = beat_t'(out_row_count - group_count_t'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_row_count <= '0;
    end else if (grp_fire && out_is_q8) begin
      out_row_count <= (out_row_count + group_count_t'(1) == out_row_groups) ? '0 :
          out_row_count + group_count_t'(1);
    end
  end

  // Keep the tokens in flight in order
  assign token_in  = rel_fire && !is_row;
  assign token_out = grp_fire && (grp_o.tok.kind != TokRow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_write <= '0;
      token_read  <= '0;
    end else begin
      if (token_in) begin
        token_shadow[token_write] <= rel_i.tok;
        token_write               <= token_write + shadow_t'(1);
      end
      if (token_out) begin
        token_read <= token_read + shadow_t'(1);
      end
    end
  end

  assign inflight = 32'($countones(info_valid));

  // Handshakes hold until taken
  ion_dequant_rel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rel_valid_i))
  else $error("ion_dequant: unknown rel_valid_i");

  ion_dequant_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid_i && !rel_ready_o |=> rel_valid_i && $stable(
      rel_i
  ))
  else $error("ion_dequant: released beat changed while stalled");

  ion_dequant_grp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    grp_valid_o && !grp_ready_i |=> grp_valid_o && $stable(
      grp_o
  ))
  else $error("ion_dequant: group changed while stalled");

  ion_dequant_grp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      grp_valid_o
  ) && (!grp_valid_o || !$isunknown(
      {grp_o.group, grp_o.err, grp_o.tok}
  )))
  else $error("ion_dequant: unknown group fields");

  ion_dequant_ready_after_reset :
  assert property (@(posedge clk) !running |-> !rel_ready_o)
  else $error("ion_dequant: ready before the first cycle out of reset");

  // Queues never overflow, and every entry in flight holds a credit
  ion_dequant_in_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_push |-> in_ready)
  else $error("ion_dequant: input queue full when a beat entered");

  ion_dequant_out_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    upper_ready == out_ready && upper_valid == queue_valid)
  else $error("ion_dequant: halves of the output queue out of step");

  ion_dequant_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("ion_dequant: output queue full when a group arrived");

  ion_dequant_credits_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(credits) + 32'(credit_return) + 32'(out_count) + inflight == OutDepth)
  else
    $error(
        "ion_dequant: %0d credits and %0d returning with %0d queued and %0d in flight",
        $sampled(
            credits
        ),
        $sampled(
            credit_return
        ),
        $sampled(
            out_count
        ),
        $sampled(
            inflight
        )
    );

  ion_dequant_lanes_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    product_valid == {NumLanes{info_valid[OperandLatency+WideMulLatency-1]}}
      && lane_valid == {NumLanes{result_valid}})
  else $error("ion_dequant: lane results out of step with their fields");

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_rem_check
    ion_dequant_no_remainder :
    assert property (@(posedge clk) disable iff (!rst_n)
      product_valid[lane] |-> product_rem[lane] == '0)
    else $error("ion_dequant: remainder from lane %0d, built without one", lane);
  end

  // Q8 rows arrive whole, their scale beat first and the others in order
  ion_dequant_q8_scale_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid_i && is_q8 && !in_row_open |-> is_meta)
  else $error("ion_dequant: Q8 beat %0d before its row's scale beat", $sampled(rel_i.beat));

  ion_dequant_q8_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid_i && in_row_open |-> is_q8 && !is_meta && (rel_i.beat == in_row_next))
  else
    $error(
        "ion_dequant: beat %0d inside a Q8 row, expected beat %0d",
        $sampled(
            rel_i.beat
        ),
        $sampled(
            in_row_next
        )
    );

  ion_dequant_q8_row_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid_i && is_q8 |-> rel_i.tok.row_beats >= 5'd4 && rel_i.tok.row_beats <= 5'(MaxRowBeats))
  else $error("ion_dequant: Q8 row of %0d groups", $sampled(rel_i.tok.row_beats));

  // Each Q8 row leaves as its groups, the last one first when the count is odd
  ion_dequant_q8_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    grp_valid_o && out_is_q8 |-> grp_o.group == out_group_expected)
  else
    $error(
        "ion_dequant: Q8 group %0d left, expected group %0d",
        $sampled(
            grp_o.group
        ),
        $sampled(
            out_group_expected
        )
    );

  ion_dequant_q8_rows_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    grp_valid_o && !out_is_q8 |-> out_row_count == '0)
  else
    $error("ion_dequant: entry inside a Q8 row after %0d of its groups", $sampled(out_row_count));

  // Tokens leave unchanged and in order
  ion_dequant_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_out |-> (token_read != token_write) && (grp_o.tok == token_shadow[token_read]))
  else $error("ion_dequant: token left out of order or changed");

  ion_dequant_token_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_in |-> token_write + shadow_t'(1) != token_read)
  else $error("ion_dequant: more tokens in flight than the check holds");
`endif

endmodule
