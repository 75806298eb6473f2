// PQ reader

module ion_pq_reader
  import ion_pq_pkg::*;
  import ion_pq_reader_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               job_valid,
    output logic                               job_ready,
    input  pq_job_t                            job,
    input  logic                               abort,
    output logic                               slot_open_valid,
    output pq_slot_open_t                      slot_open,
    output logic                               seg_rule_valid,
    output pq_seg_rule_t                       seg_rule,
    input  logic                               slot_free_valid,
    input  logic          [SlotWidth-1:0]      slot_free,
    output logic                               seg_ar_valid,
    input  logic                               seg_ar_ready,
    output pq_rd_req_t                         seg_ar,
    input  logic                               seg_r_valid,
    input  pq_rd_rsp_t                         seg_r,
    output logic                               data_ar_valid,
    input  logic                               data_ar_ready,
    output pq_rd_req_t                         data_ar,
    input  logic                               data_r_valid,
    input  pq_rd_rsp_t                         data_r,
    output pq_beat_t                           rel,
    output logic                               lut_in_valid,
    input  logic                               lut_in_ready,
    output logic                               scan_in_valid,
    input  logic                               lut_done,
    input  logic          [ItemSlots-1:0][1:0] credit_return
);

  typedef logic [SlotWidth-1:0] slot_t;

  logic                                               live_q;
  logic                                               take;
  slot_t                                              take_slot_q;
  logic       [         Slots-1:0]                    busy_q;
  logic       [         Slots-1:0]                    end_released_q;
  logic       [         Slots-1:0]                    marked;

  // Job table
  pq_shape_t  [         Slots-1:0]                    shape_q;
  logic       [         Slots-1:0][SegCountWidth-1:0] num_segs_q;
  logic       [         Slots-1:0][    AddrWidth-1:0] query_addr_q;
  logic       [         Slots-1:0][    AddrWidth-1:0] codebook_addr_q;
  logic       [         Slots-1:0][    AddrWidth-1:0] seg_addr_q;
  pq_status_t [         Slots-1:0]                    status_q;

  // Marks and end tokens
  logic                                               seg_err_valid;
  slot_t                                              seg_err_slot;
  logic                                               data_err_valid;
  slot_t                                              data_err_slot;
  pq_kind_e                                           data_err_kind;
  logic                                               end_valid;
  slot_t                                              end_slot;

  // Segment buffer
  logic                                               seg_head_valid;
  pq_seg_t                                            seg_head;
  logic                                               seg_pop;
  logic       [         Slots-1:0][SegCountWidth-1:0] seg_fetched;
  logic       [         Slots-1:0]                    seg_done;

  // Issue to release
  logic                                               push_valid;
  rd_entry_t                                          push_entry;
  logic       [BeatCountWidth-1:0]                    free_beats;
  logic                                               tag_free;
  logic                                               entry_free;
  logic       [   DataIdWidth-1:0]                    next_id;

  // Leave reset one cycle before taking jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Take a job into the next slot
  // Slots are taken in turn and the output unit frees them in ring order,
  // so the next slot is the one that was freed first.
  assign job_ready       = live_q && !busy_q[take_slot_q];
  assign take            = job_valid && job_ready;
  assign slot_open_valid = take;
  assign slot_open.slot  = take_slot_q;
  assign slot_open.job   = job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_slot_q    <= '0;
      busy_q         <= '0;
      end_released_q <= '0;
    end else begin
      if (take) begin
        take_slot_q <= take_slot_q + slot_t'(1);
      end
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (take && take_slot_q == slot_t'(slot)) begin
          busy_q[slot]         <= 1'b1;
          end_released_q[slot] <= 1'b0;
        end else begin
          if (slot_free_valid && slot_free == slot_t'(slot)) begin
            busy_q[slot] <= 1'b0;
          end
          if (end_valid && end_slot == slot_t'(slot)) begin
            end_released_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      shape_q[take_slot_q]         <= job.shape;
      num_segs_q[take_slot_q]      <= job.num_segs;
      query_addr_q[take_slot_q]    <= job.query_addr;
      codebook_addr_q[take_slot_q] <= job.codebook_addr;
      seg_addr_q[take_slot_q]      <= job.seg_addr;
    end
  end

  // Collect each job's status
  // Abort marks every held job whose end token has not been released, a
  // job taken in the abort cycle included. A read error sets its kind's bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (take && take_slot_q == slot_t'(slot)) begin
          status_q[slot]         <= job.status;
          status_q[slot].aborted <= job.status.aborted || abort;
        end else begin
          if (abort && busy_q[slot] && !end_released_q[slot]
              && !(end_valid && end_slot == slot_t'(slot))) begin
            status_q[slot].aborted <= 1'b1;
          end
          if (seg_err_valid && seg_err_slot == slot_t'(slot)) begin
            status_q[slot].seg_read_err <= 1'b1;
          end
          if (data_err_valid && data_err_slot == slot_t'(slot)) begin
            case (data_err_kind)
              KindQuery:    status_q[slot].query_read_err <= 1'b1;
              KindCodebook: status_q[slot].codebook_read_err <= 1'b1;
              default:      status_q[slot].code_read_err <= 1'b1;
            endcase
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      marked[slot] = (status_q[slot] != '0);
    end
  end

  // Segment-table fetch
  ion_pq_reader_seg u_seg (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .take_slot     (take_slot_q),
      .seg_addr      (seg_addr_q),
      .num_segs      (num_segs_q),
      .marked        (marked),
      .seg_ar_valid  (seg_ar_valid),
      .seg_ar_ready  (seg_ar_ready),
      .seg_ar        (seg_ar),
      .seg_r_valid   (seg_r_valid),
      .seg_r         (seg_r),
      .seg_rule_valid(seg_rule_valid),
      .seg_rule      (seg_rule),
      .err_valid     (seg_err_valid),
      .err_slot      (seg_err_slot),
      .head_valid    (seg_head_valid),
      .head          (seg_head),
      .pop           (seg_pop),
      .fetched       (seg_fetched),
      .done          (seg_done)
  );

  // Data read issue
  ion_pq_reader_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .shape         (shape_q),
      .query_addr    (query_addr_q),
      .codebook_addr (codebook_addr_q),
      .marked        (marked),
      .seg_head_valid(seg_head_valid),
      .seg_head      (seg_head),
      .seg_pop       (seg_pop),
      .seg_fetched   (seg_fetched),
      .seg_done      (seg_done),
      .free_beats    (free_beats),
      .tag_free      (tag_free),
      .entry_free    (entry_free),
      .next_id       (next_id),
      .push_valid    (push_valid),
      .push_entry    (push_entry),
      .data_ar_valid (data_ar_valid),
      .data_ar_ready (data_ar_ready),
      .data_ar       (data_ar)
  );

  // Data buffer and release
  ion_pq_reader_release u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_valid),
      .push_entry   (push_entry),
      .free_beats   (free_beats),
      .tag_free     (tag_free),
      .entry_free   (entry_free),
      .next_id      (next_id),
      .data_r_valid (data_r_valid),
      .data_r       (data_r),
      .shape        (shape_q),
      .status       (status_q),
      .err_valid    (data_err_valid),
      .err_slot     (data_err_slot),
      .err_kind     (data_err_kind),
      .end_valid    (end_valid),
      .end_slot     (end_slot),
      .rel          (rel),
      .lut_in_valid (lut_in_valid),
      .lut_in_ready (lut_in_ready),
      .scan_in_valid(scan_in_valid),
      .lut_done     (lut_done),
      .credit_return(credit_return)
  );

  // Assertions

  // Configuration the package widths were sized for
  if (Cfg.slots != Slots || Cfg.buf_beats != BufBeats || Cfg.max_burst_beats != MaxBurstBeats
      || Cfg.item_slots != ItemSlots || Cfg.queue_depth != QueueDepth
      || Cfg.max_segments != MaxSegments || Cfg.data_width != DataWidth
      || Cfg.addr_width != AddrWidth) begin : gen_cfg_check
    $error("ion_pq_reader: configuration does not match the package widths");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Slots are freed in the order they were taken, for checks only
  slot_t free_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slot_q <= '0;
    end else if (slot_free_valid) begin
      free_slot_q <= free_slot_q + slot_t'(1);
    end
  end

  // The control unit marks a waiting job aborted, and changes nothing else
  pq_job_t job_held;

  always_comb begin
    job_held = job;
    job_held.status.aborted = 1'b0;
  end

  ion_pq_reader_job_stable :
  assert property (job_valid && !job_ready |=> job_valid && $stable(
      job_held
  ) && (job.status.aborted || !$past(
      job.status.aborted
  )))
  else $error("ion_pq_reader: job changed before it was taken");

  ion_pq_reader_take_free :
  assert property (take |-> !busy_q[take_slot_q])
  else $error("ion_pq_reader: slot %0d taken while busy", take_slot_q);

  ion_pq_reader_free_busy :
  assert property (slot_free_valid |->
    busy_q[slot_free] && (end_released_q[slot_free] || (end_valid && end_slot == slot_free)))
  else $error("ion_pq_reader: slot %0d freed before its end token", slot_free);

  ion_pq_reader_free_order :
  assert property (slot_free_valid |-> slot_free == free_slot_q)
  else $error("ion_pq_reader: slot %0d freed, slot %0d was taken first", slot_free, free_slot_q);

  ion_pq_reader_end_once :
  assert property (end_valid |-> busy_q[end_slot] && !end_released_q[end_slot])
  else $error("ion_pq_reader: second end token for slot %0d", end_slot);

  // Ready and valid outputs stay low until the first cycle out of reset
  ion_pq_reader_quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !live_q |->
    !job_ready && !slot_open_valid && !seg_ar_valid && !data_ar_valid && !lut_in_valid
    && !scan_in_valid && !seg_rule_valid)
  else $error("ion_pq_reader: handshake active before the first cycle out of reset");
`endif

endmodule
