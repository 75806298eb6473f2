// PQ reader segment-table fetch

module ion_pq_reader_seg
  import ion_pq_pkg::*;
  import ion_pq_reader_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            take,
    input  logic         [SlotWidth-1:0]                    take_slot,
    input  logic         [    Slots-1:0][    AddrWidth-1:0] seg_addr,
    input  logic         [    Slots-1:0][SegCountWidth-1:0] num_segs,
    input  logic         [    Slots-1:0]                    marked,
    output logic                                            seg_ar_valid,
    input  logic                                            seg_ar_ready,
    output pq_rd_req_t                                      seg_ar,
    input  logic                                            seg_r_valid,
    input  pq_rd_rsp_t                                      seg_r,
    output logic                                            seg_rule_valid,
    output pq_seg_rule_t                                    seg_rule,
    output logic                                            err_valid,
    output logic         [SlotWidth-1:0]                    err_slot,
    output logic                                            head_valid,
    output pq_seg_t                                         head,
    input  logic                                            pop,
    output logic         [    Slots-1:0][SegCountWidth-1:0] fetched,
    output logic         [    Slots-1:0]                    done
);

  localparam int unsigned ArDepth = 2;
  localparam int unsigned JobCountWidth = idx_width(Slots + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SegCountWidth-1:0] seg_count_t;
  typedef logic [SegBufCountWidth-1:0] buf_count_t;

  // Segment-table burst in flight
  typedef struct packed {
    slot_t               slot;
    logic [SegWidth-1:0] seg;
    logic [LenWidth-1:0] len;
  } seg_burst_rec_t;

  // Segment entry fields, byte offsets times eight
  localparam int unsigned CodeAddrBit = 0;
  localparam int unsigned CountBit = 64;
  localparam int unsigned FlagsBit = 96;
  localparam int unsigned IdBaseBit = 128;
  localparam int unsigned IdAddrBit = 192;

  logic           [         JobCountWidth-1:0] jobs_q;
  slot_t                                       ptr_q;
  logic                                        started_q;
  line_t                                       line_q;
  seg_count_t                                  remain_q;
  buf_count_t                                  free_q;
  seg_count_t     [                 Slots-1:0] fetched_q;
  logic           [                 Slots-1:0] done_q;

  logic                                        active;
  logic                                        stop;
  burst_t                                      burst;
  logic                                        final_burst;
  logic                                        issue;
  logic                                        finish;
  logic                                        ar_in_ready;
  pq_rd_req_t                                  ar_in;
  logic                                        rec_in_ready;
  seg_burst_rec_t                              rec_in;
  logic                                        rec_valid;
  seg_burst_rec_t                              rec;
  logic           [              LenWidth-1:0] arrive_beat_q;
  logic                                        rec_last;
  logic                                        entry_ready;
  pq_seg_t                                     entry;
  logic                                        seg_rule_valid_q;
  pq_seg_rule_t                                seg_rule_q;

  // The fill levels of the FIFOs are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  idx_width(ArDepth+1)-1:0] ar_count;
  logic           [idx_width(SegBursts+1)-1:0] rec_count;
  logic           [      SegBufCountWidth-1:0] entry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch the table of the oldest job not yet fetched
  // A job marked failed or aborted stops at once, and one that arrived
  // marked reads nothing.
  assign active = (jobs_q != '0);
  assign stop = active && marked[ptr_q];
  assign burst = next_burst(line_q[PageBeatWidth-1:0], run_t'(remain_q));
  assign final_burst = (run_t'(remain_q) == run_t'(burst));
  assign issue       = active && started_q && !marked[ptr_q]
                       && (buf_count_t'(burst) <= free_q) && rec_in_ready && ar_in_ready;
  assign finish = stop || (issue && final_burst);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q    <= '0;
      ptr_q     <= '0;
      started_q <= 1'b0;
      line_q    <= '0;
      remain_q  <= '0;
    end else begin
      jobs_q <= jobs_q + JobCountWidth'(take) - JobCountWidth'(finish);
      if (finish) begin
        ptr_q     <= ptr_q + slot_t'(1);
        started_q <= 1'b0;
      end else if (active && !started_q) begin
        started_q <= 1'b1;
        line_q    <= seg_addr[ptr_q][AddrWidth-1:BeatShift];
        remain_q  <= num_segs[ptr_q];
      end else if (issue) begin
        line_q   <= line_q + line_t'(burst);
        remain_q <= remain_q - seg_count_t'(burst);
      end
    end
  end

  // Count each job's entries read, and mark its fetch done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q <= '0;
      done_q    <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (take && take_slot == slot_t'(slot)) begin
          fetched_q[slot] <= '0;
          done_q[slot]    <= 1'b0;
        end else if (ptr_q == slot_t'(slot)) begin
          if (issue) begin
            fetched_q[slot] <= fetched_q[slot] + seg_count_t'(burst);
          end
          if (finish) begin
            done_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  assign fetched = fetched_q;
  assign done    = done_q;

  // Reserve buffer entries at issue, free them as the issuer takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= buf_count_t'(SegBufEntries);
    end else begin
      free_q <= free_q - (issue ? buf_count_t'(burst) : '0) + buf_count_t'(pop);
    end
  end

  // Issue the read
  assign ar_in.id   = SegId;
  assign ar_in.addr = {line_q, BeatShift'(0)};
  assign ar_in.len  = 8'(burst - burst_t'(1));

  ion_fifo #(
      .data_t(pq_rd_req_t),
      .Depth (ArDepth)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(seg_ar_valid),
      .out_ready(seg_ar_ready),
      .out_data (seg_ar),
      .count    (ar_count)
  );

  // Record whose entries each burst brings
  assign rec_in.slot = ptr_q;
  assign rec_in.seg  = SegWidth'(fetched_q[ptr_q]);
  assign rec_in.len  = LenWidth'(burst - burst_t'(1));

  ion_fifo #(
      .data_t(seg_burst_rec_t),
      .Depth (SegBursts)
  ) u_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (rec_in_ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(seg_r_valid && rec_last),
      .out_data (rec),
      .count    (rec_count)
  );

  // Follow the beats of the oldest burst
  assign rec_last = (arrive_beat_q == rec.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_beat_q <= '0;
    end else if (seg_r_valid) begin
      arrive_beat_q <= rec_last ? '0 : arrive_beat_q + LenWidth'(1);
    end
  end

  // Keep the code array and count for the issuer
  assign entry.code_addr = {seg_r.data[CodeAddrBit+BeatShift+:LineWidth], BeatShift'(0)};
  assign entry.count     = seg_r.data[CountBit+:PosWidth];

  ion_fifo #(
      .data_t(pq_seg_t),
      .Depth (SegBufEntries)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_r_valid),
      .in_ready (entry_ready),
      .in_data  (entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (entry_count)
  );

  // Pass the identifier rule to the output unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rule_valid_q <= 1'b0;
    end else begin
      seg_rule_valid_q <= seg_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_r_valid) begin
      seg_rule_q.slot          <= rec.slot;
      seg_rule_q.seg           <= rec.seg + SegWidth'(arrive_beat_q);
      seg_rule_q.rule.id_array <= seg_r.data[FlagsBit];
      seg_rule_q.rule.id_addr  <= {seg_r.data[IdAddrBit+2+:AddrWidth-2], 2'b00};
      seg_rule_q.rule.id_base  <= seg_r.data[IdBaseBit+:32];
    end
  end

  assign seg_rule_valid = seg_rule_valid_q;
  assign seg_rule       = seg_rule_q;

  // Mark the job on a failed beat
  assign err_valid      = seg_r_valid && seg_r.resp[1];
  assign err_slot       = rec.slot;

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Entries reserved and not yet arrived, for checks only
  buf_count_t pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + (issue ? buf_count_t'(burst) : '0) - buf_count_t'(seg_r_valid);
    end
  end

  ion_pq_reader_seg_accounted :
  assert property (32'(free_q) + 32'(pending_q) + 32'(entry_count) == SegBufEntries)
  else $error("ion_pq_reader_seg: %0d free, %0d pending, %0d held", free_q, pending_q, entry_count);

  ion_pq_reader_seg_room :
  assert property (seg_r_valid |-> entry_ready && pending_q != '0)
  else $error("ion_pq_reader_seg: segment entry arrived with no reserved room");

  ion_pq_reader_seg_r_owner :
  assert property (seg_r_valid |-> rec_valid && seg_r.id == SegId && seg_r.last == rec_last)
  else $error("ion_pq_reader_seg: segment beat with no burst outstanding or a wrong RLAST");

  ion_pq_reader_seg_pop :
  assert property (pop |-> head_valid)
  else $error("ion_pq_reader_seg: entry taken from an empty buffer");

  ion_pq_reader_seg_jobs :
  assert property (32'(jobs_q) <= Slots)
  else $error("ion_pq_reader_seg: %0d jobs waiting", jobs_q);

  ion_pq_reader_seg_count :
  assert property (active && started_q && !marked[ptr_q] |->
    fetched_q[ptr_q] + remain_q == num_segs[ptr_q]
    && num_segs[ptr_q] != '0 && 32'(num_segs[ptr_q]) <= MaxSegments)
  else $error("ion_pq_reader_seg: %0d entries read of %0d", fetched_q[ptr_q], num_segs[ptr_q]);

  ion_pq_reader_seg_ar_stable :
  assert property (seg_ar_valid && !seg_ar_ready |=> seg_ar_valid && $stable(seg_ar))
  else $error("ion_pq_reader_seg: AR changed before it was taken");

  ion_pq_reader_seg_ar_page :
  assert property (issue |->
    32'(line_q[PageBeatWidth-1:0]) + 32'(burst) <= PageBeats && burst != '0
    && 32'(burst) <= MaxBurstBeats)
  else $error("ion_pq_reader_seg: burst of %0d beats at %h", burst, ar_in.addr);
`endif

endmodule
