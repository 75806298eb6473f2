// PQ output

module ion_pq_out
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          slot_open_valid,
    input  pq_slot_open_t                 slot_open,
    input  logic                          seg_rule_valid,
    input  pq_seg_rule_t                  seg_rule,
    output logic                          slot_free_valid,
    output logic          [SlotWidth-1:0] slot_free,
    input  logic                          result_valid,
    output logic                          result_ready,
    input  pq_result_t                    result,
    input  logic                          done_valid,
    output logic                          done_ready,
    input  pq_done_t                      done,
    output logic                          id_ar_valid,
    input  logic                          id_ar_ready,
    output pq_rd_req_t                    id_ar,
    input  logic                          id_r_valid,
    input  pq_rd_rsp_t                    id_r,
    output logic                          wr_aw_valid,
    input  logic                          wr_aw_ready,
    output pq_wr_req_t                    wr_aw,
    output logic                          wr_w_valid,
    input  logic                          wr_w_ready,
    output pq_wr_beat_t                   wr_w,
    input  logic                          wr_b_valid,
    input  pq_wr_rsp_t                    wr_b,
    output logic                          cpl_valid,
    output pq_cpl_t                       cpl
);

  localparam int unsigned NumSlots = Cfg.slots;
  localparam int unsigned Entries = Cfg.result_entries;
  localparam int unsigned EntriesPerBeat = BeatBytes / ResultBytes;
  localparam int unsigned Rows = Entries / EntriesPerBeat;
  localparam int unsigned RowWidth = idx_width(Rows);
  localparam int unsigned BeatCountWidth = RowWidth + 1;
  localparam int unsigned RuleAddrWidth = SlotWidth + SegWidth;
  localparam int unsigned RuleWidth = $bits(pq_id_rule_t);
  localparam int unsigned ScoreWordWidth = 32 + 32 + 1;
  localparam int unsigned ReqDepth = 8;
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned TrackCountWidth = $clog2(TrackDepth + 1);
  localparam int unsigned WordSelWidth = 3;
  localparam int unsigned BurstWidth = $clog2(MaxBurstBeats + 1);
  localparam int unsigned BurstCountWidth = 8;
  localparam int unsigned BackDepth = 4;

  typedef logic [CellWidth-1:0] rank_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [BeatCountWidth-1:0] beats_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [BurstCountWidth-1:0] bursts_t;

  // Job of a slot
  typedef struct packed {
    logic [AddrWidth-1:0] result_addr;
    logic [AddrWidth-1:0] cpl_addr;
    logic [31:0]          cookie;
    logic [31:0]          seq;
  } slot_job_t;

  // Result in the rule lookup stage
  typedef struct packed {
    rank_t               rank;
    logic [31:0]         score;
    logic [PosWidth-1:0] pos;
  } lookup_t;

  // Identifier read waiting for its ID
  typedef struct packed {
    rank_t                   rank;
    logic [AddrWidth-1:0]    addr;
  } id_req_t;

  // Identifier read in flight
  typedef struct packed {
    rank_t                   rank;
    logic [WordSelWidth-1:0] word;
  } id_track_t;

  // Job waiting for its write responses and completion
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    bursts_t              bursts;
    logic [KWidth-1:0]    count;
    pq_status_t           status;
  } back_job_t;

  typedef enum logic [1:0] {
    FrontCollect,
    FrontAddress,
    FrontRead,
    FrontData
  } front_state_e;

  typedef enum logic [2:0] {
    BackIdle,
    BackWait,
    BackAddress,
    BackData,
    BackResponse
  } back_state_e;

  // Slot jobs
  slot_job_t                       slot_job_q      [NumSlots];

  // Rule lookup and result capture
  logic                            lookup_valid_q;
  lookup_t                         lookup_q;
  logic                            take_result;
  logic      [   RuleWidth-1:0]    rule_bits;
  pq_id_rule_t                     rule;
  logic      [AddrWidth-1:0]       id_addr;
  logic      [ScoreWordWidth-1:0]  score_word;
  logic                            write_valid_q;
  rank_t                           write_rank_q;
  logic      [ScoreWordWidth-1:0]  write_word_q;
  logic      [Entries-1:0]         resolved_q;
  logic      [Entries-1:0]         resolved_set;

  // Identifier reads
  logic                            req_push;
  logic                            req_valid;
  logic                            req_pop;
  id_req_t                         req_head;
  logic      [ReqCountWidth-1:0]   req_count;
  logic                            id_ar_valid_q;
  pq_rd_req_t                      id_ar_q;
  logic      [IdWidth-1:0]         next_id_q;
  logic      [IdReadIds-1:0]       track_push;
  logic      [IdReadIds-1:0]       track_pop;
  logic      [IdReadIds-1:0]       track_room;
  id_track_t                       track_head      [IdReadIds];
  id_track_t                       track_new;
  logic      [IdReadIds-1:0]       track_valid;
  logic      [IdWidth-1:0]         id_index;
  logic      [IdReadIds-1:0]       next_select;
  id_track_t                       id_done;
  logic                            id_failed_q;
  logic      [31:0]                id_word;

  // Front of the job: collect, then write the results
  front_state_e                    front_state_q;
  logic      [SlotWidth-1:0]       front_slot_q;
  logic      [KWidth-1:0]          front_count_q;
  pq_status_t                      front_status_q;
  beats_t                          total_beats_q;
  beats_t                          beat_q;
  beats_t    [EntriesPerBeat-1:0]  bank_beat_q;
  burst_t                          burst_left_q;
  bursts_t                         bursts_q;
  logic      [AddrWidth-1:0]       beat_addr;
  burst_t                          burst;
  logic      [7:0]                 page_beats;
  beats_t                          beats_left;
  logic                            beat_ready;
  logic      [EntriesPerBeat-1:0]  beat_mask;
  logic      [ScoreWordWidth-1:0]  score_rd         [EntriesPerBeat];
  logic      [31:0]                id_rd            [EntriesPerBeat];
  logic                            bank_read;
  logic                            front_aw;
  logic                            front_w;
  logic                            front_w_valid_q;
  pq_wr_beat_t                     front_w_q;
  logic                            back_push;
  back_job_t                       back_new;

  // Back of the job: responses and completion
  back_state_e                     back_state_q;
  logic                            back_valid;
  logic                            back_pop;
  back_job_t                       back_head;
  logic      [$clog2(BackDepth+1)-1:0] back_count;
  bursts_t                         b_count_q       [NumSlots];
  logic      [NumSlots-1:0]        b_err_q;
  logic                            cpl_b_err_q;
  pq_status_t                      back_status;
  logic                            back_aw;
  logic                            back_w;

  // Slot jobs
  always_ff @(posedge clk) begin
    if (slot_open_valid) begin
      slot_job_q[slot_open.slot].result_addr <= slot_open.job.result_addr;
      slot_job_q[slot_open.slot].cpl_addr    <= slot_open.job.cpl_addr;
      slot_job_q[slot_open.slot].cookie      <= slot_open.job.cookie;
      slot_job_q[slot_open.slot].seq         <= slot_open.job.seq;
    end
  end

  // Identifier rules of four jobs
  ion_ram_1r1w #(
      .Depth(NumSlots * Cfg.max_segments),
      .Width(RuleWidth)
  ) u_rules (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (seg_rule_valid),
      .wr_addr(RuleAddrWidth'({seg_rule.slot, seg_rule.seg})),
      .wr_data(seg_rule.rule),
      .rd_en  (take_result),
      .rd_addr(RuleAddrWidth'({result.slot, result.seg})),
      .rd_data(rule_bits)
  );
  assign rule = pq_id_rule_t'(rule_bits);

  // Take results while collecting
  // Room for two more identifier reads is kept, so the lookup stage never has to wait.
  assign take_result = result_valid && result_ready;
  assign result_ready = (front_state_q == FrontCollect) &&
      (req_count + ReqCountWidth'(2) <= ReqCountWidth'(ReqDepth));
  assign done_ready = (front_state_q == FrontCollect) && !lookup_valid_q && !write_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= take_result;
    end
  end

  always_ff @(posedge clk) begin
    if (take_result) begin
      lookup_q.rank  <= result.rank;
      lookup_q.score <= result.score;
      lookup_q.pos   <= result.pos;
    end
  end

  // Resolve an identifier from its rule
  assign id_addr    = rule.id_addr + AddrWidth'({lookup_q.pos, 2'b00});
  assign score_word = {rule.id_array, rule.id_base + 32'(lookup_q.pos), lookup_q.score};
  assign req_push   = lookup_valid_q && rule.id_array;

  // Register the score word ahead of the banks
  // The identifier sum follows the rule read, and the four banks' write data
  // pins are a heavy load, so the word is written a cycle after its lookup
  // and its entry counts as resolved from then on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      write_rank_q <= lookup_q.rank;
      write_word_q <= score_word;
    end
  end

  // Result banks, one per entry of a beat
  for (genvar entry = 0; entry < EntriesPerBeat; entry++) begin : gen_bank
    logic score_write;
    logic id_write;

    assign score_write = write_valid_q &&
        (write_rank_q[$clog2(EntriesPerBeat)-1:0] == entry);
    assign id_write = id_r_valid && (id_done.rank[$clog2(EntriesPerBeat)-1:0] == entry);

    ion_ram_1r1w #(
        .Depth(Rows),
        .Width(ScoreWordWidth)
    ) u_scores (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (score_write),
        .wr_addr(row_t'(write_rank_q >> $clog2(EntriesPerBeat))),
        .wr_data(write_word_q),
        .rd_en  (bank_read),
        .rd_addr(row_t'(bank_beat_q[entry])),
        .rd_data(score_rd[entry])
    );

    ion_ram_1r1w #(
        .Depth(Rows),
        .Width(32)
    ) u_ids (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (id_write),
        .wr_addr(row_t'(id_done.rank >> $clog2(EntriesPerBeat))),
        .wr_data(id_word),
        .rd_en  (bank_read),
        .rd_addr(row_t'(bank_beat_q[entry])),
        .rd_data(id_rd[entry])
    );
  end

  // Identifier reads wait for an ID with room
  // The lookup stage keeps room for its reads, so the queue's ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  ion_fifo #(
      .data_t(id_req_t),
      .Depth (ReqDepth)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (),
      .in_data  ({lookup_q.rank, id_addr}),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data (req_head),
      .count    (req_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign id_index  = next_id_q - IdReadFirst;
  assign req_pop   = req_valid && !id_ar_valid_q && ((track_room & next_select) != '0);
  assign track_new = '{rank: req_head.rank, word: req_head.addr[4:2]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_ar_valid_q <= 1'b0;
      id_ar_q       <= '0;
      next_id_q     <= IdReadFirst;
    end else begin
      if (id_ar_valid && id_ar_ready) id_ar_valid_q <= 1'b0;
      if (req_pop) begin
        id_ar_valid_q <= 1'b1;
        id_ar_q.id    <= next_id_q;
        id_ar_q.addr  <= {req_head.addr[AddrWidth-1:5], 5'b0};
        id_ar_q.len   <= '0;
        next_id_q     <= (next_id_q == IdReadFirst + IdWidth'(IdReadIds - 1)) ? IdReadFirst :
            next_id_q + IdWidth'(1);
      end
    end
  end

  assign id_ar_valid = id_ar_valid_q;
  assign id_ar       = id_ar_q;

  // Reads of one ID return in order, so each ID keeps its own queue of ranks
  for (genvar id = 0; id < IdReadIds; id++) begin : gen_track
    logic [TrackCountWidth-1:0] track_count;

    assign next_select[id] = (id_index == IdWidth'(id));
    assign track_push[id]  = req_pop && next_select[id];
    assign track_pop[id]  = id_r_valid && (id_r.id == IdReadFirst + IdWidth'(id));

    ion_fifo #(
        .data_t(id_track_t),
        .Depth (TrackDepth)
    ) u_track (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (track_push[id]),
        .in_ready (track_room[id]),
        .in_data  (track_new),
        .out_valid(track_valid[id]),
        .out_ready(track_pop[id]),
        .out_data (track_head[id]),
        .count    (track_count)
    );

    logic unused_track_count;
    assign unused_track_count = ^track_count;
  end

  // Pick the returning identifier
  always_comb begin
    id_done = track_head[0];
    for (int id = 0; id < IdReadIds; id++) begin
      if (id_r.id == IdReadFirst + IdWidth'(id)) id_done = track_head[id];
    end
  end

  always_comb begin
    id_word = '0;
    for (int word = 0; word < BeatBytes / 4; word++) begin
      if (id_done.word == WordSelWidth'(word)) id_word = id_r.data[32*word+:32];
    end
    if (id_r.resp != RespOkay) id_word = IdReadFailed;
  end

  // Mark resolved entries
  always_comb begin
    resolved_set = '0;
    if (write_valid_q && !write_word_q[ScoreWordWidth-1]) resolved_set[write_rank_q] = 1'b1;
    if (id_r_valid) resolved_set[id_done.rank] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_q  <= '0;
      id_failed_q <= 1'b0;
    end else if (back_push) begin
      resolved_q  <= '0;
      id_failed_q <= 1'b0;
    end else begin
      resolved_q <= resolved_q | resolved_set;
      if (id_r_valid && id_r.resp != RespOkay) id_failed_q <= 1'b1;
    end
  end

  // Copy the beat for each bank's read address
  // The identifier banks are flops, and their read multiplexers with the
  // result logic are too many loads for the beat register until layout
  // buffers it, so each bank reads a copy of its own, which synthesis keeps
  // apart. The copies step as beat_q does below.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_beat_q <= '0;
    end else if (front_state_q == FrontCollect && done_valid && done_ready) begin
      bank_beat_q <= '0;
    end else if (front_state_q == FrontData && front_w_valid_q && wr_w_ready) begin
      bank_beat_q <= {EntriesPerBeat{beat_q + beats_t'(1)}};
    end
  end

  // Size the next result burst
  // A burst takes at most 16 beats and ends at a 4 KB page.
  assign beat_addr  = slot_job_q[front_slot_q].result_addr + AddrWidth'({beat_q, 5'b0});
  assign page_beats = 8'(PageBytes / BeatBytes) - 8'(beat_addr[11:5]);
  assign beats_left = total_beats_q - beat_q;
  always_comb begin
    burst = burst_t'(MaxBurstBeats);
    if (beats_left < beats_t'(burst)) burst = burst_t'(beats_left);
    if (page_beats < 8'(burst)) burst = burst_t'(page_beats);
  end

  // A beat goes out once every entry of it is resolved
  always_comb begin
    for (int entry = 0; entry < EntriesPerBeat; entry++) begin
      beat_mask[entry] = (KWidth + 2)'({beat_q, 2'b00}) + (KWidth + 2)'(entry) <
          (KWidth + 2)'(front_count_q);
    end
  end
  assign beat_ready = ((resolved_q[{beat_q[RowWidth-1:0], 2'b00}+:EntriesPerBeat] | ~beat_mask) ==
      '1);

  // Front state
  assign front_aw  = (front_state_q == FrontAddress) && (back_state_q != BackData) &&
      !(back_state_q == BackAddress);
  assign front_w   = front_w_valid_q;
  assign bank_read = (front_state_q == FrontRead) && beat_ready && !front_w_valid_q;
  always_comb begin
    back_new                    = '{slot: front_slot_q, bursts: bursts_q, count: front_count_q,
        status: front_status_q};
    back_new.status.id_read_err = id_failed_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_state_q   <= FrontCollect;
      front_slot_q    <= '0;
      front_count_q   <= '0;
      front_status_q  <= '0;
      total_beats_q   <= '0;
      beat_q          <= '0;
      burst_left_q    <= '0;
      bursts_q        <= '0;
      front_w_valid_q <= 1'b0;
      front_w_q       <= '0;
      back_push       <= 1'b0;
    end else begin
      back_push <= 1'b0;
      unique case (front_state_q)
        FrontCollect: begin
          if (done_valid && done_ready) begin
            front_slot_q   <= done.slot;
            front_count_q  <= done.count;
            front_status_q <= done.status;
            total_beats_q  <= beats_t'((done.count + KWidth'(EntriesPerBeat - 1)) >>
                $clog2(EntriesPerBeat));
            beat_q         <= '0;
            bursts_q       <= '0;
            if (done.count == '0) begin
              back_push <= 1'b1;
            end else begin
              front_state_q <= FrontAddress;
            end
          end
        end
        FrontAddress: begin
          if (wr_aw_valid && wr_aw_ready && front_aw) begin
            burst_left_q  <= burst;
            bursts_q      <= bursts_q + bursts_t'(1);
            front_state_q <= FrontRead;
          end
        end
        FrontRead: begin
          if (bank_read) front_state_q <= FrontData;
        end
        FrontData: begin
          if (!front_w_valid_q) begin
            front_w_valid_q <= 1'b1;
            front_w_q.last  <= (burst_left_q == burst_t'(1));
            front_w_q.data  <= '0;
            front_w_q.strb  <= '0;
            for (int entry = 0; entry < EntriesPerBeat; entry++) begin
              front_w_q.data[64*entry+:32] <= score_rd[entry][31:0];
              front_w_q.data[64*entry+32+:32] <= score_rd[entry][64] ? id_rd[entry] :
                  score_rd[entry][63:32];
              front_w_q.strb[8*entry+:8] <= {8{beat_mask[entry]}};
            end
          end else if (wr_w_ready) begin
            front_w_valid_q <= 1'b0;
            beat_q          <= beat_q + beats_t'(1);
            burst_left_q    <= burst_left_q - burst_t'(1);
            if (burst_left_q != burst_t'(1)) begin
              front_state_q <= FrontRead;
            end else if (beat_q + beats_t'(1) != total_beats_q) begin
              front_state_q <= FrontAddress;
            end else begin
              front_state_q <= FrontCollect;
              back_push     <= 1'b1;
            end
          end
        end
        default: front_state_q <= FrontCollect;
      endcase
    end
  end

  // Jobs waiting for their responses, in ring order
  // At most four jobs hold slots, so the queue never fills
  /* verilator lint_off PINCONNECTEMPTY */
  ion_fifo #(
      .data_t(back_job_t),
      .Depth (BackDepth)
  ) u_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (back_push),
      .in_ready (),
      .in_data  (back_new),
      .out_valid(back_valid),
      .out_ready(back_pop),
      .out_data (back_head),
      .count    (back_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Count result write responses per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NumSlots; slot++) b_count_q[slot] <= '0;
      b_err_q     <= '0;
      cpl_b_err_q <= 1'b0;
    end else begin
      if (slot_open_valid) begin
        b_count_q[slot_open.slot] <= '0;
        b_err_q[slot_open.slot]   <= 1'b0;
      end
      if (wr_b_valid && !wr_b.cpl) begin
        b_count_q[wr_b.slot] <= b_count_q[wr_b.slot] + bursts_t'(1);
        if (wr_b.err) b_err_q[wr_b.slot] <= 1'b1;
      end
      if (wr_b_valid && wr_b.cpl) cpl_b_err_q <= wr_b.err;
    end
  end

  // Back state: wait for the results' responses, then write the completion record
  always_comb begin
    back_status               = back_head.status;
    back_status.out_write_err = b_err_q[back_head.slot];
  end
  assign back_aw = (back_state_q == BackAddress) && !front_w_valid_q &&
      (front_state_q != FrontRead) && (front_state_q != FrontData);
  assign back_w = (back_state_q == BackData);
  assign back_pop = (back_state_q == BackResponse) && wr_b_valid && wr_b.cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_state_q <= BackIdle;
    end else begin
      unique case (back_state_q)
        BackIdle: if (back_valid) back_state_q <= BackWait;
        BackWait: begin
          if (b_count_q[back_head.slot] == back_head.bursts) back_state_q <= BackAddress;
        end
        BackAddress: if (back_aw && wr_aw_ready) back_state_q <= BackData;
        BackData: if (wr_w_ready) back_state_q <= BackResponse;
        BackResponse: if (wr_b_valid && wr_b.cpl) back_state_q <= BackIdle;
        default: back_state_q <= BackIdle;
      endcase
    end
  end

  // Write channels
  always_comb begin
    wr_aw       = '0;
    wr_aw_valid = 1'b0;
    if (back_aw) begin
      wr_aw_valid = 1'b1;
      wr_aw.addr  = slot_job_q[back_head.slot].cpl_addr;
      wr_aw.len   = '0;
      wr_aw.slot  = back_head.slot;
      wr_aw.cpl   = 1'b1;
    end else if (front_aw) begin
      wr_aw_valid = 1'b1;
      wr_aw.addr  = beat_addr;
      wr_aw.len   = 8'(burst - burst_t'(1));
      wr_aw.slot  = front_slot_q;
      wr_aw.cpl   = 1'b0;
    end

    wr_w       = front_w_q;
    wr_w_valid = front_w;
    if (back_w) begin
      wr_w_valid       = 1'b1;
      wr_w             = '0;
      wr_w.data[31:0]  = slot_job_q[back_head.slot].cookie;
      wr_w.data[63:32] = 32'(back_status);
      wr_w.data[95:64] = 32'(back_head.count);
      wr_w.data[127:96] = slot_job_q[back_head.slot].seq;
      wr_w.strb        = '1;
      wr_w.last        = 1'b1;
    end
  end

  // Completion
  assign cpl_valid          = back_pop;
  assign cpl.seq            = slot_job_q[back_head.slot].seq;
  always_comb begin
    cpl.status               = back_status;
    cpl.status.cpl_write_err = wr_b.err;
  end
  assign slot_free_valid    = back_pop;
  assign slot_free          = back_head.slot;

  logic unused_bits;
  assign unused_bits = ^{track_valid, back_count, cpl_b_err_q, id_r.last};

  // Assertions
`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_pq_out_request_room :
  assert property (req_push |-> req_count < ReqCountWidth'(ReqDepth))
  else $error("ion_pq_out: identifier read with no room");

  ion_pq_out_id_return :
  assert property (id_r_valid |-> (track_valid & track_pop) != '0)
  else $error("ion_pq_out: identifier beat with no read in flight");

  // An identifier returns only after the score word of its entry is written
  ion_pq_out_id_after_word :
  assert property (id_r_valid |-> !(lookup_valid_q && lookup_q.rank == id_done.rank)
                   && !(write_valid_q && write_rank_q == id_done.rank))
  else $error("ion_pq_out: identifier of rank %0d returned before its score word", id_done.rank);

  ion_pq_out_bank_beat :
  assert property (bank_beat_q == {EntriesPerBeat{beat_q}})
  else $error("ion_pq_out: a bank's beat copy differs from beat %0d", beat_q);

  ion_pq_out_single_writer :
  assert property (!(front_aw && back_aw) && !(front_w && back_w))
  else $error("ion_pq_out: two writers on one channel");

  ion_pq_out_aw_in_page :
  assert property (wr_aw_valid |->
      13'(wr_aw.addr[11:0]) + 13'(BeatBytes) * 13'(wr_aw.len + 1) <= 13'(PageBytes))
  else $error("ion_pq_out: write burst crosses a 4 KB page");

  ion_pq_out_rank_order :
  assert property (take_result && lookup_valid_q |-> result.rank == lookup_q.rank + rank_t'(1))
  else $error("ion_pq_out: results out of rank order");

  ion_pq_out_responses_bounded :
  assert property (back_state_q == BackWait |-> b_count_q[back_head.slot] <= back_head.bursts)
  else $error("ion_pq_out: more write responses than bursts");

  ion_pq_out_w_stable :
  assert property (wr_w_valid && !wr_w_ready |=> wr_w_valid && $stable(wr_w))
  else $error("ion_pq_out: write data changed while stalled");
`endif

endmodule
