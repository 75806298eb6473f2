// Accumulator array

module ion_accum
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         grp_valid_i,
    output logic                         grp_ready_o,
    input  ion_grp_t                     grp_i,
    output logic                         bag_valid_o,
    input  logic                         bag_ready_i,
    output ion_bag_t                     bag_o,
    input  logic                         bank_free_i,
    input  logic                         bank_free_id_i,
    input  logic                         mrg_rd_en_i,
    input  logic                         mrg_rd_bank_i,
    input  logic     [BankAddrWidth-1:0] mrg_rd_addr_i,
    output logic     [BankWordWidth-1:0] mrg_rd_data_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Partials * MaxRowBeats;
  localparam int unsigned Fp32Width = 32;
  localparam int unsigned Bf16Width = 16;
  // Build S keeps only the upper half of each value, which holds the bf16 element
  localparam int unsigned ValueWidth = Cfg.quant ? Fp32Width : Bf16Width;
  localparam int unsigned EntryDataWidth = Lanes * ValueWidth;
  // A Q8 weighted row adds its product remainder into the compensation
  localparam int unsigned KahanAdds = Cfg.quant ? 5 : 4;
  localparam int unsigned BagQueueDepth = 4;
  localparam int unsigned BagCountWidth = $clog2(BagQueueDepth + 1);

  // Stage numbers, counted from the input register
  // The bank read is placed to meet the product at the operand register, so
  // it follows the multiplier's latency, which is longer in build Q.
  localparam int unsigned FirstStage = 1;
  localparam int unsigned ProductLatency = Cfg.quant ? WideMulLatency : MulLatency;
  localparam int unsigned ReadStage = ProductLatency - RamReadLatency;
  localparam int unsigned OperandStage = ReadStage + RamReadLatency;
  localparam int unsigned WriteStage = OperandStage + 1 + KahanAdds * AddLatency;
  localparam int unsigned ReadToWrite = WriteStage - ReadStage;
  // Rows i and i + 8 of a bag are at least this many groups apart
  localparam int unsigned RevisitBeats = Partials * 4;

  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [BagCountWidth-1:0] bag_count_t;

  // Control of one pipeline stage
  typedef struct packed {
    logic       valid;
    logic       row;
    logic       read;
    logic       first;
    logic       max;
    logic       q8_weighted;
    logic       bag_end;
    logic       bank;
    bank_addr_t addr;
  } stage_t;

  // Input register
  typedef struct packed {
    ion_tok_kind_e             kind;
    logic                      bank_needed;
    logic [EntryDataWidth-1:0] data;
    bank_addr_t                addr;
    logic                      first;
    logic                      max;
    logic                      q8_weighted;
    logic                      err;
    ion_bag_t                  bag;
  } entry_t;

  // Keep the input closed in reset and in the first cycle after it
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Select the bits of each value that the lane multiplier takes
  logic [EntryDataWidth-1:0] entry_data;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_entry_data
    assign entry_data[lane*ValueWidth+:ValueWidth] =
        grp_i.data[(lane+1)*Fp32Width-ValueWidth+:ValueWidth];
  end

  // Form the input entry
  entry_t entry_next;

  always_comb begin
    entry_next.kind        = grp_i.tok.kind;
    entry_next.bank_needed = (grp_i.tok.kind != TokJobEnd);
    entry_next.data        = entry_data;
    entry_next.addr        = {grp_i.tok.partial, grp_i.group};
    entry_next.first       = grp_i.tok.first;
    entry_next.max         = (grp_i.tok.mode == ModeMax);
    entry_next.q8_weighted = Cfg.quant && grp_i.tok.q8 && (grp_i.tok.mode == ModeWeighted);
    entry_next.err         = grp_i.err;
    entry_next.bag         = '0;
    entry_next.bag.job_end = (grp_i.tok.kind == TokJobEnd);
    entry_next.bag.job     = grp_i.tok.job;
    entry_next.bag.status  = grp_i.tok.status;
    if (grp_i.tok.kind == TokBagEnd) begin
      entry_next.bag.bag       = grp_i.tok.bag;
      entry_next.bag.discard   = grp_i.tok.discard;
      entry_next.bag.mode      = grp_i.tok.mode;
      entry_next.bag.row_beats = grp_i.tok.row_beats;
    end
  end

  // Input register
  logic   entry_valid;
  entry_t entry;
  logic   entry_go;
  logic   grp_fire;

  assign grp_ready_o = running && (!entry_valid || entry_go);
  assign grp_fire    = grp_valid_i && grp_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else if (grp_ready_o) begin
      entry_valid <= grp_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (grp_fire) begin
      entry <= entry_next;
    end
  end

  // Copy the weight for every lane
  // Sum and max multiply by one, whatever weight the token carries. One weight register would
  // drive all sixteen multipliers and miss the clock behind its buffer tree, so each lane loads
  // its own copy, which synthesis keeps apart.
  logic [Bf16Width-1:0] weight_next;
  logic [Bf16Width-1:0] lane_weight [Lanes];

  assign weight_next = (grp_i.tok.mode == ModeWeighted) ? grp_i.tok.weight : Bf16One;

  (* keep *)
  always_ff @(posedge clk) begin
    if (grp_fire) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        lane_weight[lane] <= weight_next;
      end
    end
  end

  // Pipeline control
  stage_t                stage       [FirstStage:WriteStage];

  // Bank state
  logic   [NumBanks-1:0] bank_avail;
  logic   [NumBanks-1:0] merge_owned;
  logic                  fill_bank;
  logic                  bag_open;
  logic   [Partials-1:0] bag_used;
  logic                  bag_err;

  // Check a read against every write still in the pipeline
  // A pair written in the cycle that reads it would return the old word, so
  // the read waits for every write that lands in its read cycle or later.
  // Rows of a bag are far enough apart that this wait only occurs where rows
  // of a poisoned bag were never released.
  logic                  entry_read;
  logic                  hazard;

  assign entry_read = (entry.kind == TokRow) && !entry.first;

  always_comb begin
    hazard = 1'b0;
    for (int unsigned index = FirstStage; index <= WriteStage - ReadStage; index++) begin
      if (stage[index].valid && stage[index].row && (stage[index].bank == fill_bank) &&
          (stage[index].addr == entry.addr)) begin
        hazard = entry_read;
      end
    end
  end

  // Decide whether the entry enters the pipeline
  logic bank_ready;
  logic queue_ready;
  logic token_go;
  logic claim;

  assign bank_ready = bag_open || bank_avail[fill_bank];
  assign entry_go = entry_valid && (!entry.bank_needed || bank_ready) && !hazard &&
      ((entry.kind == TokRow) || queue_ready);
  assign token_go = entry_go && (entry.kind != TokRow);
  assign claim = entry_go && entry.bank_needed && !bag_open;

  // Collect the bag record
  ion_bag_t bag_record;

  always_comb begin
    bag_record = entry.bag;
    if (entry.kind == TokBagEnd) begin
      bag_record.bank = fill_bank;
      bag_record.used = bag_used;
      bag_record.status.row_read_err = entry.bag.status.row_read_err || bag_err;
    end
  end

  // Track the bag being filled
  logic bag_close;
  logic release_bank;
  logic release_id;

  assign bag_close = entry_go && (entry.kind == TokBagEnd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank <= 1'b0;
      bag_open  <= 1'b0;
      bag_used  <= '0;
      bag_err   <= 1'b0;
    end else if (bag_close) begin
      fill_bank <= !fill_bank;
      bag_open  <= 1'b0;
      bag_used  <= '0;
      bag_err   <= 1'b0;
    end else if (entry_go && (entry.kind == TokRow)) begin
      bag_open <= 1'b1;
      bag_used[entry.addr[BankAddrWidth-1-:PartialWidth]] <= 1'b1;
      bag_err <= bag_err || entry.err;
    end
  end

  // Hand banks to the merge unit and take them back
  assign release_bank = stage[WriteStage].valid && stage[WriteStage].bag_end;
  assign release_id   = stage[WriteStage].bank;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_avail[bank]  <= 1'b1;
        merge_owned[bank] <= 1'b0;
      end else begin
        if (bank_free_i && (bank_free_id_i == 1'(bank))) begin
          bank_avail[bank]  <= 1'b1;
          merge_owned[bank] <= 1'b0;
        end else begin
          if (claim && (fill_bank == 1'(bank))) begin
            bank_avail[bank] <= 1'b0;
          end
          if (release_bank && (release_id == 1'(bank))) begin
            merge_owned[bank] <= 1'b1;
          end
        end
      end
    end
  end

  // Hold bag records until their token leaves the write stage
  logic       queue_push;
  logic       queue_out_valid;
  logic       queue_pop;
  ion_bag_t   queue_out;
  bag_count_t queue_count;
  bag_count_t released;
  logic       token_leaves;

  assign queue_push   = token_go;
  assign token_leaves = stage[WriteStage].valid && !stage[WriteStage].row;
  assign bag_valid_o  = queue_out_valid && (released != '0);
  assign bag_o        = queue_out;
  assign queue_pop    = bag_valid_o && bag_ready_i;

  ion_fifo #(
      .data_t(ion_bag_t),
      .Depth (BagQueueDepth)
  ) u_bag_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (bag_record),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
    end else if (token_leaves && !queue_pop) begin
      released <= released + bag_count_t'(1);
    end else if (queue_pop && !token_leaves) begin
      released <= released - bag_count_t'(1);
    end
  end

  // Advance the control pipeline
  stage_t stage_in;

  always_comb begin
    stage_in             = '0;
    stage_in.valid       = entry_go;
    stage_in.row         = (entry.kind == TokRow);
    stage_in.read        = entry_read;
    stage_in.first       = entry.first;
    stage_in.max         = entry.max;
    stage_in.q8_weighted = entry.q8_weighted;
    stage_in.bag_end     = (entry.kind == TokBagEnd);
    stage_in.bank        = fill_bank;
    stage_in.addr        = entry.addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = FirstStage; index <= WriteStage; index++) begin
        stage[index] <= '0;
      end
    end else begin
      stage[FirstStage] <= stage_in;
      for (int unsigned index = FirstStage + 1; index <= WriteStage; index++) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  // Bank ports
  logic       [     NumBanks-1:0] bank_wr_en;
  bank_addr_t                     bank_wr_addr;
  logic       [BankWordWidth-1:0] bank_wr_data;
  logic       [     NumBanks-1:0] bank_rd_en;
  bank_addr_t                     bank_rd_addr [NumBanks];
  logic       [BankWordWidth-1:0] bank_rd_data [NumBanks];
  logic                           acc_read;
  logic                           acc_write;

  assign acc_read = stage[ReadStage].valid && stage[ReadStage].read;
  assign acc_write = stage[WriteStage].valid && stage[WriteStage].row;
  assign bank_wr_addr = stage[WriteStage].addr;

  // The merge unit's read address goes through one mux whose select is a flop
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    assign bank_wr_en[bank] = acc_write && (stage[WriteStage].bank == 1'(bank));

    always_comb begin
      if (merge_owned[bank]) begin
        bank_rd_en[bank]   = mrg_rd_en_i && (mrg_rd_bank_i == 1'(bank));
        bank_rd_addr[bank] = mrg_rd_addr_i;
      end else begin
        bank_rd_en[bank]   = acc_read && (stage[ReadStage].bank == 1'(bank));
        bank_rd_addr[bank] = stage[ReadStage].addr;
      end
    end

    ion_ram_1r1w #(
        .Depth(BankDepth),
        .Width(BankWordWidth)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(bank_wr_addr),
        .wr_data(bank_wr_data),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank])
    );
  end

  // Return merge reads from the bank last read
  logic merge_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_bank_q <= 1'b0;
    end else if (mrg_rd_en_i) begin
      merge_bank_q <= mrg_rd_bank_i;
    end
  end

  assign mrg_rd_data_o = bank_rd_data[merge_bank_q];

  // Lanes
  logic [BankWordWidth-1:0] operand_pairs;
  logic [        Lanes-1:0] lane_valid;

  assign operand_pairs = bank_rd_data[stage[OperandStage].bank];

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    ion_accum_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .mul_valid_i     (entry_go && (entry.kind == TokRow)),
        .value_i         (entry.data[lane*ValueWidth+:ValueWidth]),
        .weight_i        (lane_weight[lane]),
        .op_valid_i      (stage[OperandStage].valid && stage[OperandStage].row),
        .op_first_i      (stage[OperandStage].first),
        .op_max_i        (stage[OperandStage].max),
        .op_q8_weighted_i(stage[OperandStage].q8_weighted),
        .pair_i          (operand_pairs[lane*LaneWordWidth+:LaneWordWidth]),
        .word_valid_o    (lane_valid[lane]),
        .word_o          (bank_wr_data[lane*LaneWordWidth+:LaneWordWidth])
    );
  end

  // Assertions
  // Check the configuration against the package sizes that the ports use
  if (Cfg.lanes != Lanes || Cfg.partials != Partials || Cfg.data_width != DataWidth)
  begin : gen_cfg_check
    $error("ion_accum: configuration does not match the port widths");
  end

  if (ProductLatency < FirstStage + RamReadLatency) begin : gen_product_check
    $error("ion_accum: product arrives before the stored pair can be read");
  end

  if (ReadToWrite >= RevisitBeats) begin : gen_distance_check
    $error("ion_accum: read to write distance reaches the revisit distance");
  end

  ion_accum_grp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grp_valid_i))
  else $error("ion_accum: unknown grp_valid_i");

  ion_accum_grp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    grp_valid_i && !grp_ready_o |=> grp_valid_i && $stable(
      grp_i
  ))
  else $error("ion_accum: group changed while stalled");

  ion_accum_bag_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bag_valid_o && !bag_ready_i |=> bag_valid_o && $stable(
      bag_o
  ))
  else $error("ion_accum: bag record changed while stalled");

  ion_accum_bag_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) released <= queue_count)
  else $error("ion_accum: more bag records released than queued");

  ion_accum_job_end_outside_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid && (entry.kind == TokJobEnd) |-> !bag_open)
  else $error("ion_accum: job end inside a bag");

  ion_accum_no_write_to_merge_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_write |-> !merge_owned[stage[WriteStage].bank])
  else $error("ion_accum: write to a bank that the merge unit owns");

  ion_accum_no_read_of_merge_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_read |-> !merge_owned[stage[ReadStage].bank])
  else $error("ion_accum: accumulator read of a bank that the merge unit owns");

  ion_accum_merge_reads_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_rd_en_i |-> merge_owned[mrg_rd_bank_i])
  else $error("ion_accum: merge read of a bank that it does not own");

  ion_accum_free_owned_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_free_i |-> merge_owned[bank_free_id_i] && !bank_avail[bank_free_id_i])
  else $error("ion_accum: free of a bank that the merge unit does not own");

  ion_accum_release_filled_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_bank |-> !bank_avail[release_id] && !merge_owned[release_id])
  else $error("ion_accum: bank handed over twice");

  ion_accum_lanes_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid == {Lanes{acc_write}})
  else $error("ion_accum: lane results out of step with the write stage");

  // No pair is read while its write is still in the pipeline
  for (genvar index = ReadStage + 1; index <= WriteStage; index++) begin : gen_hazard_check
    ion_accum_no_stale_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      acc_read && stage[index].valid && stage[index].row |->
        (stage[index].bank != stage[ReadStage].bank) ||
        (stage[index].addr != stage[ReadStage].addr))
    else $error("ion_accum: pair read while its write is in stage %0d", index);
  end

  // Cover the stalls that only unusual traffic reaches
  ion_accum_hazard_wait_cover :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && hazard);

  ion_accum_queue_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && !queue_ready);

  ion_accum_bank_wait_cover :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && !bank_ready);

  // Every pair read is written back to the same place within the revisit distance
  logic       read_bank;
  bank_addr_t read_addr;
  logic       write_bank;

  assign read_bank  = stage[ReadStage].bank;
  assign read_addr  = stage[ReadStage].addr;
  assign write_bank = stage[WriteStage].bank;

  // The formatter breaks local variable assignments apart
  // verilog_format: off
  property read_written_back;
    logic       bank;
    bank_addr_t addr;
    @(posedge clk) disable iff (!rst_n)
      (acc_read, bank = read_bank, addr = read_addr) |->
        ##(ReadToWrite) acc_write && (write_bank == bank) && (bank_wr_addr == addr);
  endproperty
  // verilog_format: on

  ion_accum_read_to_write :
  assert property (read_written_back)
  else $error("ion_accum: read not written back within %0d cycles", ReadToWrite);

endmodule
