// PQ lookup table builder

module ion_pq_lut_build
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  pq_beat_t                  in_beat,
    input  logic                      rel_end,
    input  logic                      end_lookup,
    output logic       [LutBanks-1:0] lut_wr_en,
    output pq_lut_wr_t [LutBanks-1:0] lut_wr,
    output logic                      lut_done
);

  // Side outputs of the lanes after the first are unused
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned ElemWidth = 16;
  localparam int unsigned MaxDim = 256;
  localparam int unsigned QueryBeats = MaxDim / Lanes;
  localparam int unsigned ChunkWidth = $clog2(QueryBeats);
  localparam int unsigned EntrySlots = Lanes / 2;
  localparam int unsigned SpanWidth = 3;
  localparam int unsigned EndCountWidth = 3;

  // An entry of 32 terms spans two beats and the tree's fifth level
  localparam logic [SpanWidth-1:0] LongSpan = SpanWidth'(5);

  // Acceptance to the write on lut_wr: input register, lane with its term
  // register, tree of five adder levels, write register
  localparam int unsigned LaneLatency = MulLatency + AddLatency + 1;
  localparam int unsigned TreeLatency = 5 * AddLatency;
  localparam int unsigned BuildLatency = 1 + LaneLatency + TreeLatency + 1;

  typedef logic [ElemWidth-1:0] elem_t;
  typedef logic [31:0] word_t;
  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [BankWidth-1:0] bank_t;

  // Beat control carried beside the data
  typedef struct packed {
    pq_dim_e                 dim;
    pq_sub_e                 sub;
    chunk_t                  chunk;
    logic [LutAddrWidth-1:0] row;
    logic                    last;
  } ctl_t;

  // Terms per entry as a power of two, d = D / M
  function automatic span_t span_of(pq_dim_e dim, pq_sub_e sub);
    return span_t'(3) + span_t'(dim) - span_t'(sub);
  endfunction

  // Subspace count M minus one
  function automatic bank_t sub_mask(pq_sub_e sub);
    case (sub)
      Sub8:    return bank_t'(7);
      Sub16:   return bank_t'(15);
      default: return bank_t'(31);
    endcase
  endfunction

  // Banks that take the entries of one beat
  // A beat of d <= 16 completes 16 / d entries, those of subspaces
  // chunk * 16 / d onwards, and a beat of d = 32 completes subspace chunk / 2
  // on its second half. Bank b holds subspace b mod M.
  function automatic logic [LutBanks-1:0] bank_mask(pq_dim_e dim, pq_sub_e sub, chunk_t chunk);
    logic  [LutBanks-1:0] mask;
    span_t                span;
    bank_t                subspace;
    span = span_of(dim, sub);
    for (int unsigned bank = 0; bank < LutBanks; bank++) begin
      subspace = bank_t'(bank) & sub_mask(sub);
      if (span == LongSpan) begin
        mask[bank] = chunk[0] && (subspace == (bank_t'(chunk) >> 1));
      end else begin
        mask[bank] = ((subspace >> (span_t'(4) - span)) == bank_t'(chunk));
      end
    end
    return mask;
  endfunction

  // Leave reset one cycle before taking beats
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Count end tokens between release and the scanner's lookup
  logic [EndCountWidth-1:0] ends_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_pending_q <= '0;
    end else begin
      ends_pending_q <= ends_pending_q + EndCountWidth'(rel_end) - EndCountWidth'(end_lookup);
    end
  end

  // Accept a beat
  // A job's first codebook beat waits until every end token released before
  // it has passed the lookup, so that its writes never overtake the reads of
  // the previous job. Only the tag's kind, shape, flags and beat index are
  // used here.
  /* verilator lint_off UNUSEDSIGNAL */
  pq_tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    is_query;
  logic    is_codebook;
  logic    codebook_start;
  logic    accept;

  assign tag            = in_beat.tag;
  assign is_query       = (tag.kind == KindQuery);
  assign is_codebook    = (tag.kind == KindCodebook);
  assign codebook_start = is_codebook && tag.first;
  assign in_ready       = live_q && !(codebook_start && (ends_pending_q != '0));
  assign accept         = in_valid && in_ready;

  // Load the query
  // A query beat is never held, so its write does not wait for in_ready,
  // whose end token count would otherwise reach every query flop.
  elem_t [QueryBeats-1:0][Lanes-1:0] query_q;

  always_ff @(posedge clk) begin
    if (in_valid && live_q && is_query) begin
      query_q[tag.beat[ChunkWidth-1:0]] <= in_beat.data;
    end
  end

  // Split the codebook beat index into row and chunk
  ctl_t beat_ctl;

  always_comb begin
    beat_ctl.dim  = tag.shape.dim;
    beat_ctl.sub  = tag.shape.sub;
    beat_ctl.last = tag.last;
    case (tag.shape.dim)
      Dim64: begin
        beat_ctl.chunk = chunk_t'(tag.beat[1:0]);
        beat_ctl.row   = tag.beat[9:2];
      end
      Dim128: begin
        beat_ctl.chunk = chunk_t'(tag.beat[2:0]);
        beat_ctl.row   = tag.beat[10:3];
      end
      default: begin
        beat_ctl.chunk = tag.beat[3:0];
        beat_ctl.row   = tag.beat[11:4];
      end
    endcase
  end

  // Register the lane operands
  // The operands load in every cycle, because an enable from the handshake
  // would reach hundreds of flops late in the cycle. The first multiplier's
  // operand is picked here, so that the metric does not fan out ahead of it.
  logic              stage_valid_q;
  logic              stage_l2_q;
  ctl_t              stage_ctl_q;
  elem_t [Lanes-1:0] beat_query;
  elem_t [Lanes-1:0] stage_query_q;
  elem_t [Lanes-1:0] stage_centroid_q;
  elem_t [Lanes-1:0] stage_cross_centroid_q;
  elem_t [Lanes-1:0] stage_factor_q;

  assign beat_query = query_q[beat_ctl.chunk];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= accept && is_codebook;
    end
  end

  always_ff @(posedge clk) begin
    stage_l2_q       <= (tag.shape.metric == MetricL2);
    stage_ctl_q      <= beat_ctl;
    stage_query_q    <= beat_query;
    stage_centroid_q <= in_beat.data;
    stage_factor_q   <= (tag.shape.metric == MetricL2) ? in_beat.data : beat_query;
  end

  // Copy the centroid for the cross term
  // Each centroid bit feeds both multipliers of its lane, too many loads for
  // one register until layout buffers it, so the -2qc product reads a copy,
  // which synthesis keeps apart.
  (* keep *)
  always_ff @(posedge clk) begin
    stage_cross_centroid_q <= in_beat.data;
  end

  // Element lanes
  logic  [Lanes-1:0] lane_valid;
  word_t [Lanes-1:0] lane_term;
  ctl_t              lane_ctl;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    if (lane == 0) begin : gen_carry
      ion_pq_lut_lane #(
          .side_t(ctl_t)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .in_valid         (stage_valid_q),
          .in_l2            (stage_l2_q),
          .in_factor        (stage_factor_q[lane]),
          .in_query         (stage_query_q[lane]),
          .in_centroid      (stage_centroid_q[lane]),
          .in_cross_centroid(stage_cross_centroid_q[lane]),
          .in_side          (stage_ctl_q),
          .out_valid        (lane_valid[lane]),
          .term             (lane_term[lane]),
          .out_side         (lane_ctl)
      );
    end else begin : gen_plain
      ion_pq_lut_lane #(
          .side_t(logic)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .in_valid         (stage_valid_q),
          .in_l2            (stage_l2_q),
          .in_factor        (stage_factor_q[lane]),
          .in_query         (stage_query_q[lane]),
          .in_centroid      (stage_centroid_q[lane]),
          .in_cross_centroid(stage_cross_centroid_q[lane]),
          .in_side          (1'b0),
          .out_valid        (lane_valid[lane]),
          .term             (lane_term[lane]),
          .out_side         ()
      );
    end
  end

  // Sum the terms into entries
  span_t                  lane_span;
  logic                   tree_valid;
  word_t [EntrySlots-1:0] tree_entries;
  ctl_t                   tree_ctl;

  assign lane_span = span_of(lane_ctl.dim, lane_ctl.sub);

  ion_pq_lut_tree #(
      .side_t(ctl_t)
  ) u_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (lane_valid[0]),
      .in_terms   (lane_term),
      .in_span    (lane_span),
      .in_second  ((lane_span == LongSpan) && lane_ctl.chunk[0]),
      .in_side    (lane_ctl),
      .out_valid  (tree_valid),
      .out_entries(tree_entries),
      .out_side   (tree_ctl)
  );

  // Spread the entries over the banks
  // Bank b takes entry b mod (16 / d), which is its subspace less the beat's
  // first subspace, because 16 / d divides M.
  span_t                tree_span;
  logic  [LutBanks-1:0] write_mask;
  word_t [LutBanks-1:0] bank_data;

  assign tree_span  = span_of(tree_ctl.dim, tree_ctl.sub);
  assign write_mask = bank_mask(tree_ctl.dim, tree_ctl.sub, tree_ctl.chunk);

  always_comb begin
    for (int unsigned bank = 0; bank < LutBanks; bank++) begin
      case (tree_span)
        span_t'(1): bank_data[bank] = tree_entries[bank%8];
        span_t'(2): bank_data[bank] = tree_entries[bank%4];
        span_t'(3): bank_data[bank] = tree_entries[bank%2];
        default:    bank_data[bank] = tree_entries[0];
      endcase
    end
  end

  // Register the writes
  logic write_valid_q;
  logic write_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_last_q  <= 1'b0;
      lut_wr_en     <= '0;
      lut_done      <= 1'b0;
    end else begin
      write_valid_q <= tree_valid;
      write_last_q  <= tree_valid && tree_ctl.last;
      lut_wr_en     <= tree_valid ? write_mask : '0;
      lut_done      <= write_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid) begin
      for (int unsigned bank = 0; bank < LutBanks; bank++) begin
        lut_wr[bank].addr <= tree_ctl.row;
        lut_wr[bank].data <= bank_data[bank];
      end
    end
  end

  // Configuration check
  if ((Cfg.lanes != Lanes) || (Cfg.lut_banks != LutBanks) ||
      (Cfg.lut_entries != LutEntries)) begin : gen_cfg_check
    $error("ion_pq_lut_build: configuration differs from the package sizes");
  end

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Shadow of every accepted codebook beat, for checks only
  logic [BuildLatency-1:0] shadow_valid_q;
  ctl_t                    shadow_ctl_q   [BuildLatency];
  ctl_t                    write_ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[BuildLatency-2:0], accept && is_codebook};
    end
  end

  always_ff @(posedge clk) begin
    shadow_ctl_q[0] <= beat_ctl;
    for (int unsigned stage = 1; stage < BuildLatency; stage++) begin
      shadow_ctl_q[stage] <= shadow_ctl_q[stage-1];
    end
    write_ctl_q <= tree_ctl;
  end

  // Count the writes that each bank is owed by the entries of the beat
  // This walks from entries to banks, the reverse of bank_mask.
  logic [LutBanks-1:0][1:0] bank_targets;

  always_comb begin
    int unsigned entries;
    int unsigned first_subspace;
    int unsigned subspaces;
    int unsigned span;
    span = int'(span_of(write_ctl_q.dim, write_ctl_q.sub));
    subspaces = int'(sub_mask(write_ctl_q.sub)) + 1;
    if (span == int'(LongSpan)) begin
      entries = write_ctl_q.chunk[0] ? 1 : 0;
      first_subspace = int'(write_ctl_q.chunk) / 2;
    end else begin
      entries = 16 >> span;
      first_subspace = int'(write_ctl_q.chunk) * entries;
    end
    bank_targets = '0;
    for (int unsigned entry = 0; entry < EntrySlots; entry++) begin
      for (int unsigned bank = 0; bank < LutBanks; bank++) begin
        if ((entry < entries) && (bank % subspaces == first_subspace + entry)) begin
          bank_targets[bank] = bank_targets[bank] + 2'd1;
        end
      end
    end
  end

  ion_pq_lut_ready_in_reset :
  assert property (@(posedge clk) !live_q |-> !in_ready)
  else $error("ion_pq_lut_build: ready before the first cycle out of reset");

  ion_pq_lut_beat_kind :
  assert property (in_valid |-> (is_query || is_codebook) && (tag.shape.dim != 2'd3)
                   && (tag.shape.sub != 2'd3))
  else $error("ion_pq_lut_build: beat of kind %0d or shape out of range", tag.kind);

  ion_pq_lut_beat_held :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_beat))
  else $error("ion_pq_lut_build: beat changed while waiting");

  ion_pq_lut_end_lookup_counted :
  assert property (end_lookup && !rel_end |-> (ends_pending_q != '0))
  else $error("ion_pq_lut_build: end token looked up but never released");

  ion_pq_lut_end_count_room :
  assert property (rel_end && !end_lookup |-> (ends_pending_q != '1))
  else $error("ion_pq_lut_build: too many end tokens before the lookup");

  ion_pq_lut_constant_latency :
  assert property (write_valid_q == shadow_valid_q[BuildLatency-1] &&
                   (!write_valid_q || (write_ctl_q == shadow_ctl_q[BuildLatency-1])))
  else $error("ion_pq_lut_build: a codebook beat took other than %0d cycles", BuildLatency);

  for (genvar bank = 0; bank < LutBanks; bank++) begin : gen_bank_check
    ion_pq_lut_one_write_per_bank :
    assert property (write_valid_q |-> (bank_targets[bank] <= 2'd1)
                     && (lut_wr_en[bank] == (bank_targets[bank] == 2'd1)))
    else
      $error(
          "ion_pq_lut_build: bank %0d owed %0d writes, enable %0b",
          bank,
          bank_targets[bank],
          lut_wr_en[bank]
      );
  end

  ion_pq_lut_no_write_idle :
  assert property (!write_valid_q |-> (lut_wr_en == '0))
  else $error("ion_pq_lut_build: write without a beat");

  ion_pq_lut_done_after_write :
  assert property (lut_done |-> $past(lut_wr_en != '0))
  else $error("ion_pq_lut_build: lut_done without the last beat's writes");

  ion_pq_lut_lanes_together :
  assert property (lane_valid == {Lanes{lane_valid[0]}})
  else $error("ion_pq_lut_build: lanes out of step");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
