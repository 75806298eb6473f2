// PQ reader data read issue

module ion_pq_reader_issue
  import ion_pq_pkg::*;
  import ion_pq_reader_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               take,
    input  pq_shape_t  [         Slots-1:0]                    shape,
    input  logic       [         Slots-1:0][    AddrWidth-1:0] query_addr,
    input  logic       [         Slots-1:0][    AddrWidth-1:0] codebook_addr,
    input  logic       [         Slots-1:0]                    marked,
    input  logic                                               seg_head_valid,
    input  pq_seg_t                                            seg_head,
    output logic                                               seg_pop,
    input  logic       [         Slots-1:0][SegCountWidth-1:0] seg_fetched,
    input  logic       [         Slots-1:0]                    seg_done,
    input  logic       [BeatCountWidth-1:0]                    free_beats,
    input  logic                                               tag_free,
    input  logic                                               entry_free,
    input  logic       [   DataIdWidth-1:0]                    next_id,
    output logic                                               push_valid,
    output rd_entry_t                                          push_entry,
    output logic                                               data_ar_valid,
    input  logic                                               data_ar_ready,
    output pq_rd_req_t                                         data_ar
);

  localparam int unsigned ArDepth = 2;
  localparam int unsigned JobCountWidth = idx_width(Slots + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SegCountWidth-1:0] seg_count_t;

  // Steps of one job's reads
  typedef enum logic [2:0] {
    PhaseStart,
    PhaseQuery,
    PhaseCodebook,
    PhaseSegment,
    PhaseCodes,
    PhaseEnd
  } phase_e;

  // Next segment with codes, found ahead of the issuer
  typedef struct packed {
    line_t                line;
    run_t                 beats;
    logic [TailWidth-1:0] tail;
    logic [SegWidth-1:0]  seg;
  } next_seg_t;

  logic       [       JobCountWidth-1:0] jobs_q;
  slot_t                                 ptr_q;
  phase_e                                phase_q;
  line_t                                 line_q;
  run_t                                  remain_q;
  run_t                                  beat_q;
  logic                                  first_q;
  logic       [            SegWidth-1:0] seg_q;
  logic       [           TailWidth-1:0] tail_q;
  seg_count_t                            popped_q;
  logic                                  next_valid_q;
  next_seg_t                             next_q;

  logic                                  active;
  logic                                  job_marked;
  pq_dim_e                               job_dim;
  pq_sub_e                               job_sub;
  logic                                  look_done;
  logic                                  next_take;
  run_t                                  head_beats;
  logic                                  head_keep;
  burst_t                                burst;
  logic                                  final_burst;
  logic                                  bursting;
  logic                                  resolved;
  logic                                  codes_end;
  logic                                  room;
  logic                                  issue;
  logic                                  token;
  logic                                  ar_in_ready;
  pq_rd_req_t                            ar_in;

  // The fill level of the AR register is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [idx_width(ArDepth+1)-1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign active = (jobs_q != '0);
  assign job_marked = marked[ptr_q];
  assign job_dim = shape[ptr_q].dim;
  assign job_sub = shape[ptr_q].sub;

  // Look ahead through the segment table
  // Entries are taken in order, empty segments are passed over and the next
  // one with codes waits in a register, so the issuer knows at a segment's
  // last burst whether it is the job's last. A marked job's entries are
  // taken and dropped until every entry that was read has been taken.
  assign look_done = seg_done[ptr_q] && (popped_q == seg_fetched[ptr_q]);
  assign head_beats = code_beats(seg_head.count, job_sub);
  assign head_keep = !job_marked && (head_beats != '0);
  assign seg_pop    = active && seg_head_valid && (popped_q != seg_fetched[ptr_q])
                      && (job_marked || !next_valid_q || next_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q     <= '0;
      next_valid_q <= 1'b0;
    end else if (token) begin
      popped_q     <= '0;
      next_valid_q <= 1'b0;
    end else begin
      if (seg_pop) begin
        popped_q <= popped_q + seg_count_t'(1);
      end
      if (seg_pop && head_keep) begin
        next_valid_q <= 1'b1;
      end else if (next_take || job_marked) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_pop && head_keep) begin
      next_q.line  <= seg_head.code_addr[AddrWidth-1:BeatShift];
      next_q.beats <= head_beats;
      next_q.tail  <= tail_items(seg_head.count[1:0], job_sub);
      next_q.seg   <= SegWidth'(popped_q);
    end
  end

  // Size the next burst
  assign burst = next_burst(line_q[PageBeatWidth-1:0], remain_q);
  assign final_burst = (remain_q == run_t'(burst));
  assign bursting    = (phase_q == PhaseQuery) || (phase_q == PhaseCodebook)
                       || (phase_q == PhaseCodes);
  assign resolved = next_valid_q || look_done;
  assign codes_end = !next_valid_q && look_done;
  assign next_take   = !job_marked && next_valid_q
                       && ((phase_q == PhaseSegment)
                           || ((phase_q == PhaseCodes) && issue && final_burst));

  // Issue a burst once every beat of it has a buffer slot
  // A segment's last burst also waits until the look-ahead knows whether
  // another segment with codes follows.
  assign room = (BeatCountWidth'(burst) <= free_beats) && tag_free && entry_free && ar_in_ready;
  assign issue       = active && bursting && !job_marked && room
                       && ((phase_q != PhaseCodes) || !final_burst || resolved);
  assign token = active && (phase_q == PhaseEnd) && look_done && entry_free;

  // Step through the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q   <= '0;
      ptr_q    <= '0;
      phase_q  <= PhaseStart;
      line_q   <= '0;
      remain_q <= '0;
      beat_q   <= '0;
      first_q  <= 1'b0;
      seg_q    <= '0;
      tail_q   <= '0;
    end else begin
      jobs_q <= jobs_q + JobCountWidth'(take) - JobCountWidth'(token);

      if (issue) begin
        line_q   <= line_q + line_t'(burst);
        remain_q <= remain_q - run_t'(burst);
        beat_q   <= beat_q + run_t'(burst);
        first_q  <= 1'b0;
      end

      case (phase_q)
        PhaseStart: begin
          if (active) begin
            if (job_marked) begin
              phase_q <= PhaseEnd;
            end else begin
              phase_q  <= PhaseQuery;
              line_q   <= query_addr[ptr_q][AddrWidth-1:BeatShift];
              remain_q <= query_beats(job_dim);
              beat_q   <= '0;
              first_q  <= 1'b1;
            end
          end
        end
        PhaseQuery: begin
          if (job_marked) begin
            phase_q <= PhaseEnd;
          end else if (issue && final_burst) begin
            phase_q  <= PhaseCodebook;
            line_q   <= codebook_addr[ptr_q][AddrWidth-1:BeatShift];
            remain_q <= codebook_beats(job_dim);
            beat_q   <= '0;
            first_q  <= 1'b1;
          end
        end
        PhaseCodebook: begin
          if (job_marked) begin
            phase_q <= PhaseEnd;
          end else if (issue && final_burst) begin
            phase_q <= PhaseSegment;
            first_q <= 1'b1;
          end
        end
        PhaseSegment: begin
          if (job_marked || (!next_valid_q && look_done)) begin
            phase_q <= PhaseEnd;
          end else if (next_valid_q) begin
            phase_q  <= PhaseCodes;
            line_q   <= next_q.line;
            remain_q <= next_q.beats;
            beat_q   <= '0;
            seg_q    <= next_q.seg;
            tail_q   <= next_q.tail;
          end
        end
        PhaseCodes: begin
          if (job_marked) begin
            phase_q <= PhaseEnd;
          end else if (issue && final_burst) begin
            if (next_valid_q) begin
              line_q   <= next_q.line;
              remain_q <= next_q.beats;
              beat_q   <= '0;
              seg_q    <= next_q.seg;
              tail_q   <= next_q.tail;
            end else begin
              phase_q <= PhaseEnd;
            end
          end
        end
        default: begin
          if (token) begin
            phase_q <= PhaseStart;
            ptr_q   <= ptr_q + slot_t'(1);
          end
        end
      endcase
    end
  end

  // Queue the burst or the end token for release
  assign push_valid = issue || token;

  always_comb begin
    push_entry      = '0;
    push_entry.slot = ptr_q;
    if (token) begin
      push_entry.kind = KindEnd;
    end else begin
      case (phase_q)
        PhaseQuery:    push_entry.kind = KindQuery;
        PhaseCodebook: push_entry.kind = KindCodebook;
        default:       push_entry.kind = KindCodes;
      endcase
      push_entry.first = first_q;
      push_entry.last  = final_burst && ((phase_q != PhaseCodes) || codes_end);
      push_entry.beat  = beat_q;
      push_entry.len   = LenWidth'(burst - burst_t'(1));
      if (phase_q == PhaseCodes) begin
        push_entry.seg     = seg_q;
        push_entry.seg_end = final_burst;
        push_entry.tail    = tail_q;
      end
    end
  end

  // Issue the read on the next data ID
  assign ar_in.id   = IdWidth'(next_id);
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
      .out_valid(data_ar_valid),
      .out_ready(data_ar_ready),
      .out_data (data_ar),
      .count    (ar_count)
  );

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_reader_issue_jobs :
  assert property (32'(jobs_q) <= Slots)
  else $error("ion_pq_reader_issue: %0d jobs waiting", jobs_q);

  ion_pq_reader_issue_room :
  assert property (issue |-> 32'(burst) <= 32'(free_beats) && tag_free && entry_free)
  else $error("ion_pq_reader_issue: burst of %0d beats with %0d slots free", burst, free_beats);

  ion_pq_reader_issue_burst :
  assert property (issue |->
    burst != '0 && 32'(burst) <= MaxBurstBeats && run_t'(burst) <= remain_q
    && 32'(line_q[PageBeatWidth-1:0]) + 32'(burst) <= PageBeats)
  else $error("ion_pq_reader_issue: burst of %0d beats at %h crosses a page", burst, ar_in.addr);

  ion_pq_reader_issue_one :
  assert property (!(issue && token))
  else $error("ion_pq_reader_issue: burst and end token in one cycle");

  ion_pq_reader_issue_token :
  assert property (token |-> look_done && !next_valid_q)
  else $error("ion_pq_reader_issue: end token with segment entries left");

  ion_pq_reader_issue_popped :
  assert property (active |-> popped_q <= seg_fetched[ptr_q])
  else $error("ion_pq_reader_issue: %0d entries taken of %0d read", popped_q, seg_fetched[ptr_q]);

  ion_pq_reader_issue_pop :
  assert property (seg_pop |-> seg_head_valid)
  else $error("ion_pq_reader_issue: entry taken from an empty buffer");

  ion_pq_reader_issue_codes_last :
  assert property (issue && phase_q == PhaseCodes && final_burst |-> resolved)
  else $error("ion_pq_reader_issue: last burst of a segment before the next segment was known");

  ion_pq_reader_issue_ar_stable :
  assert property (data_ar_valid && !data_ar_ready |=> data_ar_valid && $stable(data_ar))
  else $error("ion_pq_reader_issue: AR changed before it was taken");
`endif

endmodule
