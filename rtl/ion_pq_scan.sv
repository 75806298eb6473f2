// PQ scanner

module ion_pq_scan
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [LutBanks-1:0] lut_wr_en,
    input  pq_lut_wr_t [LutBanks-1:0] lut_wr,
    input  logic                      in_valid,
    input  pq_beat_t                  in_beat,
    output logic                      end_lookup,
    output logic                      scored_valid,
    output pq_scored_t                scored,
    output logic                      end_valid,
    output pq_end_t                   end_tok,
    output logic       [         2:0] items_scanned
);

  localparam int unsigned CodeWidth = 8;

  // Release to scored: input register, bank read, lookup register, tree of
  // five adder levels, output register
  localparam int unsigned TreeLatency = 5 * AddLatency;
  localparam int unsigned ScanLatency = 1 + RamReadLatency + 1 + TreeLatency + 1;

  typedef logic [31:0] word_t;
  typedef logic [CodeWidth-1:0] code_t;

  // Beat or end token carried beside the data
  typedef struct packed {
    logic                  is_end;
    logic [SlotWidth-1:0]  slot;
    pq_shape_t             shape;
    logic [SegWidth-1:0]   seg;
    logic [PosWidth-1:0]   pos;
    logic [ItemsWidth-1:0] items;
    pq_status_t            status;
  } ctl_t;

  // Item slots that hold an item for M subspaces
  function automatic logic [ItemSlots-1:0] live_mask(pq_sub_e sub);
    case (sub)
      Sub8:    return 4'b1111;
      Sub16:   return 4'b0011;
      default: return 4'b0001;
    endcase
  endfunction

  // Register the beat
  ctl_t                 in_ctl;
  logic                 lookup_valid_q;
  ctl_t                 lookup_ctl_q;
  code_t [LutBanks-1:0] lookup_codes_q;

  assign in_ctl.is_end = (in_beat.tag.kind == KindEnd);
  assign in_ctl.slot   = in_beat.tag.slot;
  assign in_ctl.shape  = in_beat.tag.shape;
  assign in_ctl.seg    = in_beat.tag.seg;
  assign in_ctl.pos    = in_beat.tag.pos;
  assign in_ctl.items  = in_beat.tag.items;
  assign in_ctl.status = in_beat.tag.status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lookup_ctl_q <= in_ctl;
    end
    if (in_valid && !in_ctl.is_end) begin
      lookup_codes_q <= in_beat.data;
    end
  end

  // Look up byte b of the beat in bank b
  logic                 lookup_read;
  word_t [LutBanks-1:0] bank_data;

  assign lookup_read = lookup_valid_q && !lookup_ctl_q.is_end;
  assign end_lookup  = lookup_valid_q && lookup_ctl_q.is_end;

  for (genvar bank = 0; bank < LutBanks; bank++) begin : gen_bank
    ion_ram_1p #(
        .Depth(LutEntries),
        .Width(32)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (lut_wr_en[bank]),
        .rd_en  (lookup_read),
        .addr   (lut_wr_en[bank] ? lut_wr[bank].addr : lookup_codes_q[bank]),
        .wr_data(lut_wr[bank].data),
        .rd_data(bank_data[bank])
    );
  end

  // Follow the read
  logic read_valid_q;
  ctl_t read_ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      read_ctl_q <= lookup_ctl_q;
    end
  end

  // Register the entries
  // The banks' outputs are registered before the tree, because the macros'
  // clock to output delay would otherwise sit ahead of the first adder stage.
  logic                 leaf_valid_q;
  ctl_t                 leaf_ctl_q;
  word_t [LutBanks-1:0] leaf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid_q <= 1'b0;
    end else begin
      leaf_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      leaf_ctl_q <= read_ctl_q;
    end
    if (read_valid_q && !read_ctl_q.is_end) begin
      leaf_q <= bank_data;
    end
  end

  // Sum the entries
  // End tokens take the same path as beats, so that each leaves behind the
  // last beat released before it.
  logic                  tree_valid;
  word_t [ItemSlots-1:0] tree_scores;
  ctl_t                  tree_ctl;

  ion_pq_scan_tree #(
      .side_t(ctl_t)
  ) u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (leaf_valid_q),
      .in_leaves (leaf_q),
      .in_sub    (leaf_ctl_q.shape.sub),
      .in_side   (leaf_ctl_q),
      .out_valid (tree_valid),
      .out_scores(tree_scores),
      .out_side  (tree_ctl)
  );

  // Mark the items of the beat
  logic [ItemSlots-1:0] tree_live;
  logic [ItemSlots-1:0] tree_items;

  assign tree_live = live_mask(tree_ctl.shape.sub);

  always_comb begin
    for (int unsigned slot = 0; slot < ItemSlots; slot++) begin
      tree_items[slot] = tree_live[slot] && (ItemsWidth'(slot) < tree_ctl.items);
    end
  end

  // Register the outputs
  logic      [ItemSlots-1:0] scored_live_q;
  logic      [ItemSlots-1:0] scored_items_q;
  logic      [SlotWidth-1:0] scored_slot_q;
  pq_shape_t                 scored_shape_q;
  pq_cand_t  [ItemSlots-1:0] scored_cand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scored_valid   <= 1'b0;
      end_valid      <= 1'b0;
      items_scanned  <= '0;
      scored_live_q  <= '0;
      scored_items_q <= '0;
    end else begin
      scored_valid  <= tree_valid && !tree_ctl.is_end;
      end_valid     <= tree_valid && tree_ctl.is_end;
      items_scanned <= (tree_valid && !tree_ctl.is_end) ? 3'($countones(tree_items)) : '0;
      if (tree_valid && !tree_ctl.is_end) begin
        scored_live_q  <= tree_live;
        scored_items_q <= tree_items;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid && !tree_ctl.is_end) begin
      scored_slot_q  <= tree_ctl.slot;
      scored_shape_q <= tree_ctl.shape;
      for (int unsigned slot = 0; slot < ItemSlots; slot++) begin
        scored_cand_q[slot].score <= tree_scores[slot];
        scored_cand_q[slot].seg   <= tree_ctl.seg;
        scored_cand_q[slot].pos   <= tree_ctl.pos + PosWidth'(slot);
      end
    end
    if (tree_valid && tree_ctl.is_end) begin
      end_tok.slot   <= tree_ctl.slot;
      end_tok.shape  <= tree_ctl.shape;
      end_tok.status <= tree_ctl.status;
    end
  end

  assign scored.live  = scored_live_q;
  assign scored.valid = scored_items_q;
  assign scored.cand  = scored_cand_q;
  assign scored.slot  = scored_slot_q;
  assign scored.shape = scored_shape_q;

  // Configuration check
  if ((Cfg.lut_banks != LutBanks) || (Cfg.lut_entries != LutEntries) ||
      (Cfg.item_slots != ItemSlots)) begin : gen_cfg_check
    $error("ion_pq_scan: configuration differs from the package sizes");
  end

`ifndef SYNTHESIS
  // The checks below sample rst_n with the clock. Those samples exist only in
  // simulation, so the mixed-use lint rule does not apply to them.
  /* verilator lint_off SYNCASYNCNET */
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Shadow of the input and of the beats in flight per job slot, for checks only
  localparam int unsigned InFlightWidth = $clog2(ScanLatency + 2);

  logic [ScanLatency-1:0]                    shadow_beat_q;
  logic [ScanLatency-1:0]                    shadow_end_q;
  logic [      Slots-1:0][InFlightWidth-1:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_beat_q <= '0;
      shadow_end_q  <= '0;
      in_flight_q   <= '0;
    end else begin
      shadow_beat_q <= {shadow_beat_q[ScanLatency-2:0], in_valid && !in_ctl.is_end};
      shadow_end_q  <= {shadow_end_q[ScanLatency-2:0], in_valid && in_ctl.is_end};
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        in_flight_q[slot] <= in_flight_q[slot]
            + InFlightWidth'(in_valid && !in_ctl.is_end && (in_ctl.slot == SlotWidth'(slot)))
            - InFlightWidth'(scored_valid && (scored.slot == SlotWidth'(slot)));
      end
    end
  end

  ion_pq_scan_beat_kind :
  assert property (in_valid |-> (in_beat.tag.kind == KindCodes) || (in_beat.tag.kind == KindEnd))
  else $error("ion_pq_scan: beat of kind %0d", in_beat.tag.kind);

  ion_pq_scan_items_in_range :
  assert property (in_valid && !in_ctl.is_end |-> (in_ctl.items != '0) &&
                   (in_ctl.shape.sub != 2'd3) &&
                   (int'(in_ctl.items) <= $countones(
      live_mask(in_ctl.shape.sub)
  )))
  else $error("ion_pq_scan: %0d items in a beat of M index %0d", in_ctl.items, in_ctl.shape.sub);

  ion_pq_scan_no_read_during_write :
  assert property (!(lookup_read && (lut_wr_en != '0)))
  else $error("ion_pq_scan: LUT banks %08x written while read", lut_wr_en);

  ion_pq_scan_constant_latency :
  assert property ((scored_valid == shadow_beat_q[ScanLatency-1]) &&
                   (end_valid == shadow_end_q[ScanLatency-1]))
  else $error("ion_pq_scan: a beat or end token took other than %0d cycles", ScanLatency);

  ion_pq_scan_end_behind_beats :
  assert property (end_valid |-> (in_flight_q[end_tok.slot] == '0))
  else
    $error(
        "ion_pq_scan: end token of slot %0d ahead of %0d of its beats",
        end_tok.slot,
        in_flight_q[end_tok.slot]
    );

  ion_pq_scan_valid_within_live :
  assert property (scored_valid |-> ((scored.valid & ~scored.live) == '0) && (scored.valid != '0))
  else $error("ion_pq_scan: valid items %04b outside live slots %04b", scored.valid, scored.live);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
