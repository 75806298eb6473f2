// PQ output writes

module ion_pq_out_write
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            slot_open_valid,
    input  pq_slot_open_t                                   slot_open,
    output logic                                            slot_free_valid,
    output logic          [            SlotWidth-1:0]       slot_free,
    input  logic                                            done_valid,
    output logic                                            done_ready,
    input  pq_done_t                                        done,
    input  logic          [BeatBytes/ResultBytes-1:0]       row_ready,
    input  logic          [BeatBytes/ResultBytes-1:0][31:0] row_scores,
    input  logic          [BeatBytes/ResultBytes-1:0][31:0] row_ids,
    output logic          [BeatBytes/ResultBytes-1:0]       row_mask,
    output logic                                            row_take,
    input  logic          [            Cfg.slots-1:0]       id_failed,
    output logic                                            wr_aw_valid,
    input  logic                                            wr_aw_ready,
    output pq_wr_req_t                                      wr_aw,
    output logic                                            wr_w_valid,
    input  logic                                            wr_w_ready,
    output pq_wr_beat_t                                     wr_w,
    input  logic                                            wr_b_valid,
    input  pq_wr_rsp_t                                      wr_b,
    output logic                                            cpl_valid,
    output pq_cpl_t                                         cpl
);

  localparam int unsigned NumSlots = Cfg.slots;
  localparam int unsigned EntriesPerBeat = BeatBytes / ResultBytes;
  localparam int unsigned ColumnWidth = idx_width(EntriesPerBeat);
  localparam int unsigned BurstWidth = $clog2(MaxBurstBeats + 1);
  localparam int unsigned BurstCountWidth = 8;
  localparam int unsigned PageBeatWidth = $clog2(PageBytes / BeatBytes + 1);
  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);

  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [BurstCountWidth-1:0] bursts_t;
  typedef logic [KWidth-1:0] count_t;
  typedef logic [PageBeatWidth-1:0] page_beats_t;

  // Job of a slot
  typedef struct packed {
    logic [AddrWidth-1:0] result_addr;
    logic [AddrWidth-1:0] cpl_addr;
    logic [31:0]          cookie;
    logic [31:0]          seq;
  } slot_job_t;

  // Job waiting for its write responses and completion
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    bursts_t              bursts;
    count_t               count;
    pq_status_t           status;
  } back_job_t;

  typedef enum logic [1:0] {
    WriteIdle,
    WriteAddress,
    WriteData
  } write_state_e;

  typedef enum logic [2:0] {
    CplIdle,
    CplWait,
    CplAddress,
    CplData,
    CplResponse
  } cpl_state_e;

  // Slot jobs
  slot_job_t                             slot_job_q     [NumSlots];

  // Jobs waiting for their results
  logic                                  job_valid;
  logic                                  job_pop;
  pq_done_t                              job_head;
  logic         [$clog2(NumSlots+1)-1:0] job_count;

  // Result write-out
  write_state_e                          write_state_q;
  logic         [         SlotWidth-1:0] write_slot_q;
  count_t                                write_count_q;
  pq_status_t                            write_status_q;
  count_t                                remain_q;
  logic         [         AddrWidth-1:0] beat_addr_q;
  burst_t                                burst_left_q;
  bursts_t                               bursts_q;
  count_t                                beats_left;
  page_beats_t                           page_beats;
  burst_t                                burst;
  logic                                  row_complete;
  logic                                  last_beat;
  logic                                  beat_go;
  logic                                  grant_write;

  // Write channels
  logic                                  busy_q;
  logic                                  aw_valid_q;
  pq_wr_req_t                            aw_q;
  logic                                  w_valid_q;
  pq_wr_beat_t                           w_q;

  // Responses and completion
  logic                                  back_push;
  back_job_t                             back_new;
  logic                                  back_ready;
  logic                                  back_valid;
  logic                                  back_pop;
  back_job_t                             back_head;
  logic         [$clog2(NumSlots+1)-1:0] back_count;
  cpl_state_e                            cpl_state_q;
  bursts_t                               b_count_q      [NumSlots];
  logic         [          NumSlots-1:0] b_err_q;
  pq_status_t                            cpl_status_q;
  logic                                  grant_cpl;
  logic                                  record_go;
  pq_wr_beat_t                           record;

  // Slot jobs
  always_ff @(posedge clk) begin
    if (slot_open_valid) begin
      slot_job_q[slot_open.slot].result_addr <= slot_open.job.result_addr;
      slot_job_q[slot_open.slot].cpl_addr    <= slot_open.job.cpl_addr;
      slot_job_q[slot_open.slot].cookie      <= slot_open.job.cookie;
      slot_job_q[slot_open.slot].seq         <= slot_open.job.seq;
    end
  end

  // Jobs in ring order, each with its result count
  // Every job here holds a slot, so the queue never fills
  ion_fifo #(
      .data_t(pq_done_t),
      .Depth (NumSlots)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (done_ready),
      .in_data  (done),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    (job_count)
  );

  // Size the next result burst
  // A burst takes at most 16 beats and ends at a 4 KB page.
  assign beats_left = (remain_q + count_t'(EntriesPerBeat - 1)) >> ColumnWidth;
  assign page_beats = page_beats_t'(PageBytes / BeatBytes) - page_beats_t'(beat_addr_q[$clog2(
      PageBytes
  )-1:BeatOffsetWidth]);
  always_comb begin
    burst = burst_t'(MaxBurstBeats);
    if (beats_left < count_t'(burst)) burst = burst_t'(beats_left);
    if (page_beats < page_beats_t'(burst)) burst = burst_t'(page_beats);
  end

  // A beat goes out once every entry of it is resolved
  always_comb begin
    for (int entry = 0; entry < EntriesPerBeat; entry++) begin
      row_mask[entry] = (remain_q > count_t'(entry));
    end
  end
  assign row_complete = ((row_ready | ~row_mask) == '1);
  assign last_beat = (remain_q <= count_t'(EntriesPerBeat));

  // Channel grants
  // A burst holds both channels from its address to its last beat, so the beats of two
  // bursts never interleave. A completion record goes ahead of the next result burst.
  assign grant_cpl = (cpl_state_q == CplAddress) && !busy_q;
  assign grant_write = (write_state_q == WriteAddress) && !busy_q && (cpl_state_q != CplAddress);
  assign beat_go     = (write_state_q == WriteData) && !aw_valid_q &&
      (!w_valid_q || wr_w_ready) && row_complete;
  assign record_go = (cpl_state_q == CplData) && !aw_valid_q && !w_valid_q;
  assign row_take = beat_go;

  // Write-out state
  assign job_pop = (write_state_q == WriteIdle) && job_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q  <= WriteIdle;
      write_slot_q   <= '0;
      write_count_q  <= '0;
      write_status_q <= '0;
      remain_q       <= '0;
      beat_addr_q    <= '0;
      burst_left_q   <= '0;
      bursts_q       <= '0;
    end else begin
      unique case (write_state_q)
        WriteIdle: begin
          if (job_valid && job_head.count != '0) begin
            write_slot_q   <= job_head.slot;
            write_count_q  <= job_head.count;
            write_status_q <= job_head.status;
            remain_q       <= job_head.count;
            beat_addr_q    <= slot_job_q[job_head.slot].result_addr;
            bursts_q       <= '0;
            write_state_q  <= WriteAddress;
          end
        end
        WriteAddress: begin
          if (grant_write) begin
            burst_left_q  <= burst;
            bursts_q      <= bursts_q + bursts_t'(1);
            write_state_q <= WriteData;
          end
        end
        WriteData: begin
          if (beat_go) begin
            remain_q     <= last_beat ? '0 : remain_q - count_t'(EntriesPerBeat);
            beat_addr_q  <= beat_addr_q + AddrWidth'(BeatBytes);
            burst_left_q <= burst_left_q - burst_t'(1);
            if (burst_left_q == burst_t'(1)) begin
              write_state_q <= last_beat ? WriteIdle : WriteAddress;
            end
          end
        end
        default: write_state_q <= WriteIdle;
      endcase
    end
  end

  // Hand the job on for its completion once its results are sent, or at once without results
  always_comb begin
    back_push = 1'b0;
    back_new = '{
        slot: write_slot_q,
        bursts: bursts_q,
        count: write_count_q,
        status: write_status_q
    };
    if (job_pop && job_head.count == '0) begin
      back_push = 1'b1;
      back_new  = '{slot: job_head.slot, bursts: '0, count: '0, status: job_head.status};
    end else if (beat_go && last_beat) begin
      back_push = 1'b1;
    end
  end

  // Build the completion record
  always_comb begin
    record              = '0;
    record.data[31:0]   = slot_job_q[back_head.slot].cookie;
    record.data[63:32]  = 32'(cpl_status_q);
    record.data[95:64]  = 32'(back_head.count);
    record.data[127:96] = slot_job_q[back_head.slot].seq;
    record.strb         = '1;
    record.last         = 1'b1;
  end

  // Write channel registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      w_valid_q  <= 1'b0;
      w_q        <= '0;
    end else begin
      if (wr_aw_valid && wr_aw_ready) aw_valid_q <= 1'b0;
      if (wr_w_valid && wr_w_ready) begin
        w_valid_q <= 1'b0;
        if (w_q.last) busy_q <= 1'b0;
      end

      if (grant_cpl) begin
        busy_q <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_q <= '{
            addr: slot_job_q[back_head.slot].cpl_addr,
            len: '0,
            slot: back_head.slot,
            cpl: 1'b1
        };
      end else if (grant_write) begin
        busy_q <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_q <= '{
            addr: beat_addr_q,
            len: 8'(burst - burst_t'(1)),
            slot: write_slot_q,
            cpl: 1'b0
        };
      end

      if (record_go) begin
        w_valid_q <= 1'b1;
        w_q       <= record;
      end else if (beat_go) begin
        w_valid_q <= 1'b1;
        w_q.last  <= (burst_left_q == burst_t'(1));
        for (int entry = 0; entry < EntriesPerBeat; entry++) begin
          w_q.data[64*entry+:32]    <= row_scores[entry];
          w_q.data[64*entry+32+:32] <= row_ids[entry];
          w_q.strb[8*entry+:8]      <= {8{row_mask[entry]}};
        end
      end
    end
  end

  assign wr_aw_valid = aw_valid_q;
  assign wr_aw       = aw_q;
  assign wr_w_valid  = w_valid_q;
  assign wr_w        = w_q;

  // Jobs waiting for their responses, in ring order
  // At most four jobs hold slots, so the queue never fills
  ion_fifo #(
      .data_t(back_job_t),
      .Depth (NumSlots)
  ) u_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (back_push),
      .in_ready (back_ready),
      .in_data  (back_new),
      .out_valid(back_valid),
      .out_ready(back_pop),
      .out_data (back_head),
      .count    (back_count)
  );

  // Count result write responses per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NumSlots; slot++) b_count_q[slot] <= '0;
      b_err_q <= '0;
    end else begin
      if (slot_open_valid) begin
        b_count_q[slot_open.slot] <= '0;
        b_err_q[slot_open.slot]   <= 1'b0;
      end
      if (wr_b_valid && !wr_b.cpl) begin
        b_count_q[wr_b.slot] <= b_count_q[wr_b.slot] + bursts_t'(1);
        if (wr_b.err) b_err_q[wr_b.slot] <= 1'b1;
      end
    end
  end

  // Completion: wait for the results' responses, then write the record
  // The job's identifier reads have all returned once its last beat is sent, so its status is
  // final when the record is granted.
  assign back_pop = (cpl_state_q == CplResponse) && wr_b_valid && wr_b.cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_state_q  <= CplIdle;
      cpl_status_q <= '0;
    end else begin
      unique case (cpl_state_q)
        CplIdle:     if (back_valid) cpl_state_q <= CplWait;
        CplWait: begin
          if (b_count_q[back_head.slot] == back_head.bursts) cpl_state_q <= CplAddress;
        end
        CplAddress: begin
          if (grant_cpl) begin
            cpl_status_q               <= back_head.status;
            cpl_status_q.id_read_err   <= id_failed[back_head.slot];
            cpl_status_q.out_write_err <= b_err_q[back_head.slot];
            cpl_state_q                <= CplData;
          end
        end
        CplData:     if (record_go) cpl_state_q <= CplResponse;
        CplResponse: if (back_pop) cpl_state_q <= CplIdle;
        default:     cpl_state_q <= CplIdle;
      endcase
    end
  end

  // Completion to the control unit and the slot to the reader
  assign cpl_valid = back_pop;
  assign cpl.seq   = slot_job_q[back_head.slot].seq;
  always_comb begin
    cpl.status               = cpl_status_q;
    cpl.status.cpl_write_err = wr_b.err;
  end
  assign slot_free_valid = back_pop;
  assign slot_free       = back_head.slot;

  logic unused_bits;
  assign unused_bits = ^{job_count, back_count};

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_out_job_room :
  assert property (done_valid |-> done_ready)
  else $error("ion_pq_out: more jobs done than slots");

  ion_pq_out_back_room :
  assert property (back_push |-> back_ready)
  else $error("ion_pq_out: more jobs waiting for completion than slots");

  ion_pq_out_single_writer :
  assert property (!(grant_cpl && grant_write) && !(record_go && beat_go))
  else $error("ion_pq_out: two writers on one channel");

  // A grant finds both channels idle, and beats go out only behind their own address
  ion_pq_out_grant_idle :
  assert property (grant_cpl || grant_write |-> !aw_valid_q && !w_valid_q)
  else $error("ion_pq_out: channel granted with a transfer pending");

  ion_pq_out_owner :
  assert property (beat_go || record_go |-> busy_q)
  else $error("ion_pq_out: beat sent outside its burst");

  ion_pq_out_burst_size :
  assert property (grant_write |-> burst != '0 && burst <= burst_t'(MaxBurstBeats) &&
                   count_t'(burst) <= beats_left)
  else $error("ion_pq_out: result burst of %0d beats with %0d left", burst, beats_left);

  ion_pq_out_aw_in_page :
  assert property (wr_aw_valid |->
      13'(wr_aw.addr[11:0]) + 13'(BeatBytes) * 13'(wr_aw.len + 1) <= 13'(PageBytes))
  else $error("ion_pq_out: write burst crosses a 4 KB page");

  ion_pq_out_responses_bounded :
  assert property (cpl_state_q == CplWait |-> b_count_q[back_head.slot] <= back_head.bursts)
  else $error("ion_pq_out: more write responses than bursts");

  ion_pq_out_cpl_response :
  assert property (wr_b_valid && wr_b.cpl |-> cpl_state_q == CplResponse)
  else $error("ion_pq_out: completion response with no record in flight");

  ion_pq_out_aw_stable :
  assert property (wr_aw_valid && !wr_aw_ready |=> wr_aw_valid && $stable(wr_aw))
  else $error("ion_pq_out: write address changed while stalled");

  ion_pq_out_w_stable :
  assert property (wr_w_valid && !wr_w_ready |=> wr_w_valid && $stable(wr_w))
  else $error("ion_pq_out: write data changed while stalled");
`endif

endmodule
