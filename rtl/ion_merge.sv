// Merge and output

module ion_merge
  import ion_pkg::*;
  import ion_merge_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             bag_valid_i,
    output logic                             bag_ready_o,
    input  ion_bag_t                         bag_i,
    output logic                             bank_free_o,
    output logic                             bank_free_id_o,
    output logic                             mrg_rd_en_o,
    output logic                             mrg_rd_bank_o,
    output logic         [BankAddrWidth-1:0] mrg_rd_addr_o,
    input  logic         [BankWordWidth-1:0] mrg_rd_data_i,
    input  ion_job_t                         job_table_i       [NumJobs],
    output logic                             wr_aw_valid_o,
    input  logic                             wr_aw_ready_i,
    output ion_wr_req_t                      wr_aw_o,
    output logic                             wr_w_valid_o,
    input  logic                             wr_w_ready_i,
    output ion_wr_beat_t                     wr_w_o,
    input  logic         [      NumJobs-1:0] wr_busy_i,
    input  logic         [      NumJobs-1:0] wr_err_i,
    output logic                             wr_err_clr_valid_o,
    output logic         [     JobWidth-1:0] wr_err_clr_job_o,
    input  logic                             cpl_rsp_valid_i,
    input  logic         [     JobWidth-1:0] cpl_rsp_job_i,
    input  logic                             cpl_rsp_err_i,
    output logic                             cpl_valid_o,
    output logic         [     JobWidth-1:0] cpl_job_o,
    output logic                             cpl_err_o
);

  localparam int unsigned NumBanks = 2;

  // The read queue's fill level is not needed
  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [RowBeatWidth-1:0] beat_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [TopWaitWidth-1:0] wait_t;
  typedef logic [SizeWidth-1:0] size_t;
  typedef logic [StepSpan-1:0] window_t;

  // A step of the read engine: the tree's step and the bank read behind it
  typedef struct packed {
    ion_step_t               tree;
    logic                    bank;
    logic [PartialWidth-1:0] partial;
    beat_t                   beat;
    logic                    last;
  } engine_step_t;

  if (Cfg.lanes != Lanes || Cfg.partials != Partials || Cfg.num_jobs != NumJobs)
  begin : gen_cfg_check
    $error("ion_merge: configuration does not match the package sizes");
  end

  // Partials up to the highest used one take part in the schedule
  function automatic size_t size_of(logic [Partials-1:0] used);
    size_t size;
    size = '0;
    for (int unsigned partial = 0; partial < Partials; partial++) begin
      if (used[partial]) begin
        size = size_t'(partial + 1);
      end
    end
    return size;
  endfunction

  // Cycles of a beat's schedule that each hold register is occupied
  function automatic window_t hold_mask(int unsigned size, ion_hold_e hold);
    window_t     mask;
    logic        valid;
    int unsigned issue_at;
    int unsigned left_since;
    int unsigned right_since;
    ion_left_e   left;
    ion_right_e  right;
    mask = '0;
    for (int unsigned index = 0; index < NodeCount; index++) begin
      valid       = plan(size, index).valid;
      issue_at    = plan(size, index).offset;
      left        = plan(size, index).left;
      left_since  = plan(size, index).left_since;
      right       = plan(size, index).right;
      right_since = plan(size, index).right_since;
      for (int unsigned offset = 0; offset < StepSpan; offset++) begin
        if (valid && (offset < issue_at)) begin
          if ((32'(left) == 32'(hold)) && (offset >= left_since)) begin
            mask[offset] = 1'b1;
          end
          if ((hold == HoldRootRight) && (right == RightRoot) && (offset >= right_since)) begin
            mask[offset] = 1'b1;
          end
        end
      end
    end
    return mask;
  endfunction

  // Hold the first cycle after reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Classify each record from the accumulator
  ion_rec_t      record;
  ion_read_bag_t read_bag_in;
  logic          record_ready;
  logic          read_queue_ready;
  logic          needs_free;
  logic          needs_read;
  logic          bag_take;
  logic          engine_free;
  logic          engine_free_bank;

  always_comb begin
    record.job       = bag_i.job;
    record.bag       = bag_i.bag;
    record.row_beats = bag_i.row_beats;
    record.status    = bag_i.status;
    if (bag_i.job_end) begin
      record.kind = RecJobEnd;
    end else if (bag_i.discard) begin
      record.kind = RecDiscard;
    end else if (((bag_i.status & PoisonMask) != '0)) begin
      record.kind = RecNan;
    end else if (bag_i.used == '0) begin
      record.kind = RecZero;
    end else begin
      record.kind = RecMerged;
    end
  end

  assign needs_read = (record.kind == RecMerged);
  assign needs_free = !bag_i.job_end && !needs_read;

  assign read_bag_in.bank = bag_i.bank;
  assign read_bag_in.size = size_of(bag_i.used);
  assign read_bag_in.max_mode = (bag_i.mode == ModeMax);
  assign read_bag_in.row_beats = bag_i.row_beats;

  // A bag that is not read frees its bank at once, unless the read engine frees one now
  assign bag_ready_o = running && record_ready && (!needs_free || !engine_free) &&
      (!needs_read || read_queue_ready);
  assign bag_take = bag_valid_i && bag_ready_o;

  // Bags waiting for their reads
  logic          read_bag_valid;
  logic          read_bag_pop;
  ion_read_bag_t read_bag;

  ion_fifo #(
      .data_t(ion_read_bag_t),
      .Depth (ReadQueueDepth)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bag_take && needs_read),
      .in_ready (read_queue_ready),
      .in_data  (read_bag_in),
      .out_valid(read_bag_valid),
      .out_ready(read_bag_pop),
      .out_data (read_bag),
      .count    ()
  );

  // Read engine
  // Each beat follows the fixed schedule of its size. A beat starts only
  // where its reads, node issues and hold registers find free cycles in the
  // window that the beats before it have reserved.
  beat_t        beat;
  credit_t      credits;
  wait_t        top_wait;
  logic         result_pop;
  engine_step_t steps       [ StepSpan];
  window_t      hold_busy   [HoldCount];
  engine_step_t planned     [ StepSpan];
  window_t      planned_hold[HoldCount];
  logic         conflict;
  logic         start_beat;
  logic         bag_last;
  int unsigned  bag_size;
  size_t        spacing;
  wait_t        top_next;
  engine_step_t step_now;
  ion_step_t    slot_read;
  ion_step_t    slot_data;

  assign bag_size = 32'(read_bag.size);
  assign bag_last = (beat == beat_t'(read_bag.row_beats - 5'd1));

  // Lay out the steps of the head bag's next beat
  always_comb begin
    for (int unsigned offset = 0; offset < StepSpan; offset++) begin
      planned[offset] = '0;
      for (int unsigned partial = 0; partial < Partials; partial++) begin
        if (read_offset(bag_size, partial) == offset) begin
          planned[offset].tree.read.valid = 1'b1;
          planned[offset].tree.read.to_leaf = (partial % 2 == 0) && (partial + 1 < bag_size);
          planned[offset].tree.read.to_top = (bag_size == 1);
          planned[offset].tree.read.normalize = !read_bag.max_mode && (partial % 2 == 0) &&
              (partial + 1 == bag_size);
          planned[offset].tree.read.max_mode = read_bag.max_mode;
          planned[offset].bank = read_bag.bank;
          planned[offset].partial = PartialWidth'(partial);
          planned[offset].beat = beat;
          planned[offset].last = bag_last && (last_read(bag_size) == offset);
        end
      end
      for (int unsigned index = 0; index < NodeCount; index++) begin
        if (plan(bag_size, index).valid && (plan(bag_size, index).offset == offset)) begin
          planned[offset].tree.issue.valid = 1'b1;
          planned[offset].tree.issue.left = plan(bag_size, index).left;
          planned[offset].tree.issue.right = plan(bag_size, index).right;
          planned[offset].tree.issue.dest = plan(bag_size, index).dest;
          planned[offset].tree.issue.normalize = !read_bag.max_mode &&
              plan(bag_size, index).normalize;
          planned[offset].tree.issue.max_mode = read_bag.max_mode;
        end
      end
    end
    for (int unsigned hold = 0; hold < HoldCount; hold++) begin
      planned_hold[hold] = hold_mask(bag_size, ion_hold_e'(hold));
    end
  end

  // Check the new beat against the reserved cycles
  always_comb begin
    conflict = 1'b0;
    for (int unsigned offset = 0; offset < StepSpan; offset++) begin
      if ((planned[offset].tree.read.valid && steps[offset].tree.read.valid) ||
          (planned[offset].tree.issue.valid && steps[offset].tree.issue.valid)) begin
        conflict = 1'b1;
      end
    end
    for (int unsigned hold = 0; hold < HoldCount; hold++) begin
      if ((planned_hold[hold] & hold_busy[hold]) != '0) begin
        conflict = 1'b1;
      end
    end
  end

  // Space beats by the size of the one before, so that a run of one size
  // settles on the period that its schedule is laid out for
  assign top_next = wait_t'(top_offset(bag_size));
  assign start_beat = read_bag_valid && !conflict && (credits != '0) && (spacing == '0) &&
      (top_next >= top_wait);
  assign read_bag_pop = start_beat && bag_last;
  assign step_now = start_beat ? (steps[0] | planned[0]) : steps[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat     <= '0;
      credits  <= credit_t'(ResultDepth);
      top_wait <= '0;
      spacing  <= '0;
      for (int unsigned offset = 0; offset < StepSpan; offset++) begin
        steps[offset] <= '0;
      end
      for (int unsigned hold = 0; hold < HoldCount; hold++) begin
        hold_busy[hold] <= '0;
      end
    end else begin
      if (start_beat) begin
        beat <= bag_last ? '0 : beat + beat_t'(1);
      end
      if (start_beat && !result_pop) begin
        credits <= credits - credit_t'(1);
      end else if (result_pop && !start_beat) begin
        credits <= credits + credit_t'(1);
      end
      if (start_beat) begin
        top_wait <= top_next;
      end else if (top_wait != '0) begin
        top_wait <= top_wait - wait_t'(1);
      end
      if (start_beat) begin
        spacing <= read_bag.size - size_t'(1);
      end else if (spacing != '0) begin
        spacing <= spacing - size_t'(1);
      end

      // Advance the window and reserve the new beat's cycles
      for (int unsigned offset = 0; offset + 1 < StepSpan; offset++) begin
        steps[offset] <= start_beat ? (steps[offset+1] | planned[offset+1]) : steps[offset+1];
      end
      steps[StepSpan-1] <= '0;
      for (int unsigned hold = 0; hold < HoldCount; hold++) begin
        hold_busy[hold] <= (start_beat ? (hold_busy[hold] | planned_hold[hold]) :
            hold_busy[hold]) >> 1;
      end
    end
  end

  // Bank read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_rd_en_o   <= 1'b0;
      mrg_rd_bank_o <= 1'b0;
      mrg_rd_addr_o <= '0;
      slot_read     <= '0;
      slot_data     <= '0;
    end else begin
      mrg_rd_en_o <= step_now.tree.read.valid;
      if (step_now.tree.read.valid) begin
        mrg_rd_bank_o <= step_now.bank;
        mrg_rd_addr_o <= {step_now.partial, step_now.beat};
      end
      slot_read <= step_now.tree;
      slot_data <= slot_read;
    end
  end

  // Free a bank the cycle after its last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_free      <= 1'b0;
      engine_free_bank <= 1'b0;
      bank_free_o      <= 1'b0;
      bank_free_id_o   <= 1'b0;
    end else begin
      engine_free <= step_now.last;
      if (step_now.last) begin
        engine_free_bank <= step_now.bank;
      end
      bank_free_o    <= engine_free || (bag_take && needs_free);
      bank_free_id_o <= engine_free ? engine_free_bank : bag_i.bank;
    end
  end

  // Tree
  logic                   result_valid;
  logic [ResultWidth-1:0] result;

  ion_merge_tree #(
      .Cfg(Cfg)
  ) u_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_i     (slot_data),
      .data_i     (mrg_rd_data_i),
      .res_valid_o(result_valid),
      .res_o      (result)
  );

  // Output rows and completions
  ion_merge_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_valid_i       (bag_take),
      .rec_ready_o       (record_ready),
      .rec_i             (record),
      .res_valid_i       (result_valid),
      .res_i             (result),
      .res_pop_o         (result_pop),
      .job_table_i       (job_table_i),
      .wr_aw_valid_o     (wr_aw_valid_o),
      .wr_aw_ready_i     (wr_aw_ready_i),
      .wr_aw_o           (wr_aw_o),
      .wr_w_valid_o      (wr_w_valid_o),
      .wr_w_ready_i      (wr_w_ready_i),
      .wr_w_o            (wr_w_o),
      .wr_busy_i         (wr_busy_i),
      .wr_err_i          (wr_err_i),
      .wr_err_clr_valid_o(wr_err_clr_valid_o),
      .wr_err_clr_job_o  (wr_err_clr_job_o),
      .cpl_rsp_valid_i   (cpl_rsp_valid_i),
      .cpl_rsp_job_i     (cpl_rsp_job_i),
      .cpl_rsp_err_i     (cpl_rsp_err_i),
      .cpl_valid_o       (cpl_valid_o),
      .cpl_job_o         (cpl_job_o),
      .cpl_err_o         (cpl_err_o)
  );

  // Assertions
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Banks held by the merge unit, for checks only
  logic [NumBanks-1:0] bank_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_held <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bag_take && !bag_i.job_end && (bag_i.bank == 1'(bank))) begin
          bank_held[bank] <= 1'b1;
        end else if (bank_free_o && (bank_free_id_o == 1'(bank))) begin
          bank_held[bank] <= 1'b0;
        end
      end
    end
  end

  ion_merge_bag_known :
  assert property (!$isunknown(bag_valid_i))
  else $error("ion_merge: unknown bag_valid_i");

  ion_merge_bag_stable :
  assert property (bag_valid_i && !bag_ready_o |=> bag_valid_i && $stable(bag_i))
  else $error("ion_merge: bag record changed while stalled");

  ion_merge_bag_beats :
  assert property (bag_valid_i && !bag_i.job_end |->
    (bag_i.row_beats >= 5'd4) && (bag_i.row_beats <= 5'(MaxRowBeats)))
  else $error("ion_merge: bag of %0d beats a row", bag_i.row_beats);

  ion_merge_bank_once :
  assert property (bag_take && !bag_i.job_end |-> !bank_held[bag_i.bank])
  else $error("ion_merge: bank %0d handed over while still held", bag_i.bank);

  ion_merge_free_held :
  assert property (bank_free_o |-> bank_held[bank_free_id_o])
  else $error("ion_merge: free of bank %0d that is not held", bank_free_id_o);

  ion_merge_free_once :
  assert property (bank_free_o |=> !bank_free_o || (bank_free_id_o != $past(bank_free_id_o)))
  else $error("ion_merge: bank freed twice");

  ion_merge_read_held :
  assert property (mrg_rd_en_o |-> bank_held[mrg_rd_bank_o])
  else $error("ion_merge: read of bank %0d that is not held", mrg_rd_bank_o);

  ion_merge_credit_range :
  assert property (credits <= credit_t'(ResultDepth))
  else $error("ion_merge: result credits above the buffer depth");

  // Row i goes to partial i mod 8, so a bag that is merged has used exactly
  // partials 0 up to its size less one. Gaps occur only in poisoned bags.
  ion_merge_used_contiguous :
  assert property (bag_valid_i && (record.kind == RecMerged) |->
    ((bag_i.used & (bag_i.used + Partials'(1))) == '0))
  else $error("ion_merge: merged bag with used partials 0x%h", $sampled(bag_i.used));

  ion_merge_bag_size :
  assert property (read_bag_valid |-> (read_bag.size != '0))
  else $error("ion_merge: merged bag without a used partial");

  ion_merge_ready_in_reset :
  assert property (@(posedge clk) !running |-> !bag_ready_o)
  else $error("ion_merge: bag ready before the first cycle out of reset");

endmodule
