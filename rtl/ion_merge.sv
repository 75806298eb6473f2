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

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RowBeatWidth-1:0] beat_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [TopWaitWidth-1:0] wait_t;

  if (Cfg.lanes != Lanes || Cfg.partials != Partials || Cfg.num_jobs != NumJobs)
  begin : gen_cfg_check
    $error("ion_merge: configuration does not match the package sizes");
  end

  // Partial 0 is always used, so only the others choose the unit
  function automatic ion_unit_e unit_of(logic [Partials-1:1] upper);
    if (upper == '0) begin
      return Unit1;
    end
    if (upper[Partials-1:2] == '0) begin
      return Unit2;
    end
    if (upper[Partials-1:4] == '0) begin
      return Unit4;
    end
    return Unit8;
  endfunction

  function automatic wait_t top_latency(ion_unit_e unit);
    case (unit)
      Unit1:   return wait_t'(TopLatency1);
      Unit2:   return wait_t'(TopLatency2);
      Unit4:   return wait_t'(TopLatency4);
      default: return wait_t'(TopLatency8);
    endcase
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
  assign read_bag_in.used = bag_i.used;
  assign read_bag_in.unit = unit_of(bag_i.used[Partials-1:1]);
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
  // Reads follow a fixed slot pattern of period eight. A beat of a bag with
  // partials up to k takes an aligned unit of 1, 2, 4 or 8 slots, so every
  // node issue of the tree lands in a slot that no other unit uses.
  slot_t     phase;
  logic      in_unit;
  slot_t     unit_offset;
  beat_t     beat;
  credit_t   credits;
  wait_t     top_wait;
  logic      result_pop;
  slot_t     unit_mask;
  logic      start_unit;
  logic      deciding;
  slot_t     offset;
  logic      unit_last;
  logic      bag_last;
  ion_slot_t slot_read;
  ion_slot_t slot_data;

  assign unit_mask = slot_t'((1 << read_bag.unit) - 1);
  assign start_unit = read_bag_valid && !in_unit && ((phase & unit_mask) == '0) &&
      (credits != '0) && (top_latency(
      read_bag.unit
  ) > top_wait);
  assign deciding = in_unit || start_unit;
  assign offset = in_unit ? unit_offset : '0;
  assign unit_last = (offset == unit_mask);
  assign bag_last = unit_last && (beat == beat_t'(read_bag.row_beats - 5'd1));
  assign read_bag_pop = deciding && bag_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= '0;
      in_unit     <= 1'b0;
      unit_offset <= '0;
      beat        <= '0;
      credits     <= credit_t'(ResultDepth);
      top_wait    <= '0;
    end else begin
      phase <= phase + slot_t'(1);
      if (deciding) begin
        in_unit     <= !unit_last;
        unit_offset <= offset + slot_t'(1);
        if (unit_last) begin
          beat <= bag_last ? '0 : beat + beat_t'(1);
        end
      end
      if (start_unit && !result_pop) begin
        credits <= credits - credit_t'(1);
      end else if (result_pop && !start_unit) begin
        credits <= credits + credit_t'(1);
      end
      if (start_unit) begin
        top_wait <= top_latency(read_bag.unit) - wait_t'(1);
      end else if (top_wait != '0) begin
        top_wait <= top_wait - wait_t'(1);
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
      mrg_rd_en_o <= deciding && read_bag.used[offset];
      if (deciding) begin
        mrg_rd_bank_o <= read_bag.bank;
        mrg_rd_addr_o <= {offset, beat};
      end
      slot_read.valid    <= deciding;
      slot_read.present  <= deciding && read_bag.used[offset];
      slot_read.slot     <= phase;
      slot_read.unit     <= read_bag.unit;
      slot_read.max_mode <= read_bag.max_mode;
      slot_data          <= slot_read;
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
      engine_free <= read_bag_pop;
      if (read_bag_pop) begin
        engine_free_bank <= read_bag.bank;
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

  ion_merge_ready_in_reset :
  assert property (@(posedge clk) !running |-> !bag_ready_o)
  else $error("ion_merge: bag ready before the first cycle out of reset");

endmodule
