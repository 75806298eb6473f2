// Read tracker and reorder buffer

module ion_rob
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  ion_row_req_t                req_i,
    output logic                        row_ar_valid_o,
    input  logic                        row_ar_ready_i,
    output ion_rd_req_t                 row_ar_o,
    input  logic                        row_r_valid_i,
    input  ion_rd_rsp_t                 row_r_i,
    output logic                        rel_valid_o,
    input  logic                        rel_ready_i,
    output ion_rel_t                    rel_o,
    output logic                        drop_valid_o,
    output logic         [JobWidth-1:0] drop_slot_o
);

  localparam int unsigned Tags = Cfg.num_tags;
  localparam int unsigned Ids = Cfg.num_row_ids;
  localparam int unsigned Beats = Cfg.buf_beats;
  localparam int unsigned QueueDepth = Cfg.release_depth;
  localparam int unsigned ReadsPerId = Tags / Ids;
  localparam int unsigned IdIndexWidth = idx_width(Ids);
  localparam int unsigned LaneWidth = idx_width(ReadsPerId);
  localparam int unsigned TagIndexWidth = idx_width(Tags);
  localparam int unsigned SlotWidth = idx_width(Beats);
  localparam int unsigned QueueAddrWidth = idx_width(QueueDepth);
  localparam int unsigned TagCountWidth = idx_width(Tags + 1);
  localparam int unsigned BeatCountFreeWidth = idx_width(Beats + 1);
  localparam int unsigned QueueCountWidth = idx_width(QueueDepth + 1);
  localparam int unsigned ArDepth = 2;
  localparam int unsigned ArCountWidth = idx_width(ArDepth + 1);

  // Entries read ahead of release, enough to cover the queue read latency
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = idx_width(PrefetchDepth + 1);

  typedef logic [TagIndexWidth-1:0] tag_t;
  typedef logic [IdIndexWidth-1:0] id_index_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RowBeatWidth-1:0] beat_t;
  typedef logic [QueueAddrWidth-1:0] queue_addr_t;
  typedef logic [TagCountWidth-1:0] tag_count_t;
  typedef logic [BeatCountFreeWidth-1:0] beat_count_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  // Release queue entry, in issue order
  typedef struct packed {
    ion_tok_t tok;
    tag_t     tag;
    beat_t    last_beat;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // Build Q fields of a queue entry, above the entry in the queue word
  typedef struct packed {
    logic  lead;
    logic  joined;
    logic  skip;
    beat_t stop_beat;
    slot_t lead_slot;
  } q8_entry_t;

  localparam int unsigned QueueWidth = Cfg.quant ? EntryWidth + $bits(q8_entry_t) : EntryWidth;

  typedef logic [QueueWidth-1:0] queue_word_t;

  localparam tag_count_t AllTags = tag_count_t'(Tags);
  localparam beat_count_t AllBeats = beat_count_t'(Beats);
  localparam queue_count_t AllEntries = queue_count_t'(QueueDepth);

  logic                                  live_q;

  // Issue
  logic                                  req_is_read;
  logic                                  read_fits;
  logic                                  take;
  logic                                  issue;
  logic                                  queue_push;
  beat_t                                 req_last_beat;
  tag_t                                  next_tag_q;
  slot_t                                 write_slot_q;
  queue_addr_t                           queue_write_q;
  tag_count_t                            free_tags_q;
  beat_count_t                           free_beats_q;
  queue_count_t                          free_entries_q;
  entry_t                                queue_write_entry;
  queue_word_t                           queue_write_word;
  logic                                  ar_in_ready;
  ion_rd_req_t                           ar_in;

  // Per-tag state
  slot_t                                 tag_base_q         [Tags];
  beat_t                                 tag_last_beat_q    [Tags];
  logic         [              Tags-1:0] tag_done_q;
  logic         [              Tags-1:0] tag_err_q;

  // Return
  id_index_t                             r_id;
  lane_t                                 lane_q             [ Ids];
  beat_t                                 beat_q             [ Ids];
  tag_t                                  r_tag;
  slot_t                                 r_slot;
  logic                                  r_last;
  logic                                  r_err;

  // Buffer write stage
  logic                                  write_valid_q;
  slot_t                                 write_addr_q;
  logic         [         DataWidth-1:0] write_data_q;
  tag_t                                  write_tag_q;
  logic                                  write_last_q;
  logic                                  write_err_q;

  // Release queue and its read-ahead
  queue_addr_t                           queue_read_q;
  logic                                  queue_read;
  logic                                  queue_data_valid_q;
  queue_word_t                           queue_read_data;
  logic                                  head_valid;
  queue_word_t                           head_word;
  entry_t                                head;
  logic                                  head_pop;
  logic         [PrefetchCountWidth-1:0] prefetch_count;
  logic                                  prefetch_in_ready;

  // Release
  logic                                  head_is_read;
  logic                                  head_done;
  logic                                  head_done_q;
  logic         [              Tags-1:0] done_next;
  logic                                  head_joined;
  logic                                  out_free;
  logic                                  release_go;
  logic                                  release_read;
  logic                                  release_last;
  logic                                  tag_freed;
  beat_count_t                           beats_freed;
  slot_t                                 release_addr;
  beat_t                                 release_beat;
  logic                                  release_err;
  beat_count_t                           release_size;
  beat_t                                 release_beat_q;
  slot_t                                 release_slot_q;
  logic                                  out_valid_q;
  ion_tok_t                              out_tok_q;
  beat_t                                 out_beat_q;
  logic                                  out_err_q;
  logic                                  out_frees_q;
  tag_t                                  out_tag_q;
  beat_count_t                           out_size_q;
  logic                                  out_joined;
  logic         [         DataWidth-1:0] buffer_read_data;
  logic                                  drop_valid_q;
  logic         [          JobWidth-1:0] drop_slot_q;

  // The fill levels of the AR register and the read-ahead are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      ArCountWidth-1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leave reset one cycle before taking requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Admit a request
  // A read needs a free tag, every one of its beats free in the buffer and
  // room in the AR register. Every request, token or read, needs a release
  // queue entry. All of these are counted from registers, so a tag or beat
  // that release frees is reused in the next cycle at the earliest.
  assign req_is_read = (req_i.tok.kind == TokRow);
  assign req_last_beat = beat_t'(req_i.beats - BeatCountWidth'(1));
  assign read_fits = (free_tags_q != '0) && (free_beats_q >= beat_count_t'(req_i.beats))
                     && ar_in_ready;
  assign req_ready_o = live_q && (free_entries_q != '0) && (!req_is_read || read_fits);
  assign take = req_valid_i && req_ready_o;
  assign issue = take && req_is_read;

  // Issue the read
  assign ar_in.id = IdWidth'(next_tag_q[IdIndexWidth-1:0]);
  assign ar_in.addr = req_i.addr;
  assign ar_in.len = 8'(req_last_beat);

  ion_fifo #(
      .data_t(ion_rd_req_t),
      .Depth (ArDepth)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(row_ar_valid_o),
      .out_ready(row_ar_ready_i),
      .out_data (row_ar_o),
      .count    (ar_count)
  );

  // Count the free tags and beats both with and without what release frees
  // Release frees a tag on the consumer's ready in the same cycle, so both
  // counts are formed ahead and that ready only selects one. The counts are
  // kept nets, or synthesis adds the freed beats behind the select.
  (* keep *)
  tag_count_t  tags_kept;
  (* keep *)
  tag_count_t  tags_returned;
  (* keep *)
  beat_count_t beats_kept;
  (* keep *)
  beat_count_t beats_returned;

  assign tags_kept = free_tags_q - tag_count_t'(issue);
  assign tags_returned  = free_tags_q + tag_count_t'(1) + tag_count_t'(out_joined) - tag_count_t'(issue);
  assign beats_kept = free_beats_q - (issue ? beat_count_t'(req_i.beats) : '0);
  assign beats_returned = free_beats_q + beats_freed - (issue ? beat_count_t'(req_i.beats) : '0);

  // Allocate tags, buffer beats and queue entries in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q     <= '0;
      write_slot_q   <= '0;
      queue_write_q  <= '0;
      free_tags_q    <= AllTags;
      free_beats_q   <= AllBeats;
      free_entries_q <= AllEntries;
    end else begin
      if (issue) begin
        next_tag_q   <= next_tag_q + tag_t'(1);
        write_slot_q <= write_slot_q + slot_t'(req_i.beats);
      end
      if (queue_push) begin
        queue_write_q <= queue_write_q + queue_addr_t'(1);
      end
      free_tags_q <= tag_freed ? tags_returned : tags_kept;
      free_beats_q <= tag_freed ? beats_returned : beats_kept;
      free_entries_q <= free_entries_q - queue_count_t'(queue_push) + queue_count_t'(queue_read);
    end
  end

  // Record the buffer base and length of each tag
  always_ff @(posedge clk) begin
    if (issue) begin
      tag_base_q[next_tag_q]      <= write_slot_q;
      tag_last_beat_q[next_tag_q] <= req_last_beat;
    end
  end

  // Find the tag and beat of a returning beat
  // Tag t uses ID t mod 16, so the oldest outstanding tag of an ID is its
  // lane counter above the ID bits. Every ID's slot and last-beat flag are
  // formed from its own counters ahead of the ID select, which leaves only
  // the select between the returning ID and the write register. The slots
  // are kept nets, or synthesis shares one adder behind the select.
  (* keep *)
  slot_t           id_slot [Ids];
  logic  [Ids-1:0] id_last;

  for (genvar id = 0; id < Ids; id++) begin : gen_id_slot
    tag_t id_tag;

    assign id_tag      = {lane_q[id], id_index_t'(id)};
    assign id_slot[id] = tag_base_q[id_tag] + slot_t'(beat_q[id]);
    assign id_last[id] = (beat_q[id] == tag_last_beat_q[id_tag]);
  end

  assign r_id   = row_r_i.id[IdIndexWidth-1:0];
  assign r_tag  = {lane_q[r_id], r_id};
  assign r_slot = id_slot[r_id];
  assign r_last = id_last[r_id];
  assign r_err  = (row_r_i.resp == RespSlvErr) || (row_r_i.resp == RespDecErr);

  // Advance the per-ID counters
  // The lane moves on at the last beat, which the tracked length decides.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < Ids; id++) begin
        lane_q[id] <= '0;
        beat_q[id] <= '0;
      end
    end else if (row_r_valid_i) begin
      if (r_last) begin
        lane_q[r_id] <= lane_q[r_id] + lane_t'(1);
        beat_q[r_id] <= '0;
      end else begin
        beat_q[r_id] <= beat_q[r_id] + beat_t'(1);
      end
    end
  end

  // Register the buffer write
  // The slot lookup behind the returning ID leaves no time for the address
  // to reach every tile of the buffer in the same cycle, so the write takes
  // one cycle more.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_addr_q  <= '0;
      write_tag_q   <= '0;
      write_last_q  <= 1'b0;
      write_err_q   <= 1'b0;
    end else begin
      write_valid_q <= row_r_valid_i;
      if (row_r_valid_i) begin
        write_addr_q <= r_slot;
        write_tag_q  <= r_tag;
        write_last_q <= r_last;
        write_err_q  <= r_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_r_valid_i) begin
      write_data_q <= row_r_i.data;
    end
  end

  // Mark reads complete and failed
  // Both are set from the write stage, so a read is done only once its last
  // beat is in the buffer, and release reads it a cycle later at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_done_q <= '0;
      tag_err_q  <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (issue && (next_tag_q == tag_t'(tag))) begin
          tag_done_q[tag] <= 1'b0;
          tag_err_q[tag]  <= 1'b0;
        end else if (write_valid_q && (write_tag_q == tag_t'(tag))) begin
          if (write_last_q) begin
            tag_done_q[tag] <= 1'b1;
          end
          if (write_err_q) begin
            tag_err_q[tag] <= 1'b1;
          end
        end
      end
    end
  end

  // Data buffer
  ion_ram_1r1w #(
      .Depth(Beats),
      .Width(DataWidth)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_valid_q),
      .wr_addr(write_addr_q),
      .wr_data(write_data_q),
      .rd_en  (release_read),
      .rd_addr(release_addr),
      .rd_data(buffer_read_data)
  );

  // Release queue
  assign queue_write_entry.tok       = req_i.tok;
  assign queue_write_entry.tag       = next_tag_q;
  assign queue_write_entry.last_beat = req_last_beat;

  ion_ram_1r1w #(
      .Depth(QueueDepth),
      .Width(QueueWidth)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (queue_push),
      .wr_addr(queue_write_q),
      .wr_data(queue_write_word),
      .rd_en  (queue_read),
      .rd_addr(queue_read_q),
      .rd_data(queue_read_data)
  );

  // Read the queue ahead of release
  // A read is started only while the read-ahead has room for it and for the
  // read already under way, so the read-ahead never refuses queue data.
  assign queue_read = (free_entries_q != AllEntries)
                      && (PrefetchCountWidth'(queue_data_valid_q) + prefetch_count
                          < PrefetchCountWidth'(PrefetchDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q       <= '0;
      queue_data_valid_q <= 1'b0;
    end else begin
      queue_data_valid_q <= queue_read;
      if (queue_read) begin
        queue_read_q <= queue_read_q + queue_addr_t'(1);
      end
    end
  end

  // Hold the read-ahead in entries that shift toward the head
  // The head always sits in the first entry, so release reads it from a
  // register rather than through a pointer select, which leaves the buffer's
  // read address time to reach every tile.
  queue_word_t ahead_q[PrefetchDepth];

  assign prefetch_in_ready = (prefetch_count != PrefetchCountWidth'(PrefetchDepth));
  assign head_valid        = (prefetch_count != '0);
  assign head_word         = ahead_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count <= '0;
    end else begin
      prefetch_count <= prefetch_count + PrefetchCountWidth'(queue_data_valid_q)
                        - PrefetchCountWidth'(head_pop);
    end
  end

  // Write arriving data behind the last entry that stays
  for (genvar entry = 0; entry < PrefetchDepth; entry++) begin : gen_ahead
    logic load;

    assign load = queue_data_valid_q && (head_pop ? (prefetch_count == PrefetchCountWidth'(entry + 1))
                                                  : (prefetch_count == PrefetchCountWidth'(entry)));

    if (entry + 1 < PrefetchDepth) begin : gen_shift
      always_ff @(posedge clk) begin
        if (load) begin
          ahead_q[entry] <= queue_read_data;
        end else if (head_pop) begin
          ahead_q[entry] <= ahead_q[entry+1];
        end
      end
    end else begin : gen_last
      always_ff @(posedge clk) begin
        if (load) begin
          ahead_q[entry] <= queue_read_data;
        end
      end
    end
  end

  assign head = entry_t'(head_word[EntryWidth-1:0]);

  // Look up the next head's done flag a cycle ahead
  // The next head is the entry behind the head after a pop, the arriving
  // queue word where the read-ahead runs empty, or the head itself. Each is
  // looked up in the done flags' next values and the pop only selects one,
  // so the head's tag drives no table select on the release path. A queue
  // word's tag sits above its last beat.
  localparam int unsigned TagLow = $bits(beat_t);

  logic next_from_arriving;
  logic done_head;
  logic done_ahead;
  logic done_arriving;

  assign next_from_arriving = (prefetch_count == '0)
                              || (head_pop && (prefetch_count == PrefetchCountWidth'(1)));
  assign done_head = done_next[head.tag];
  assign done_ahead = done_next[ahead_q[1][TagLow+:TagIndexWidth]];
  assign done_arriving = done_next[queue_read_data[TagLow+:TagIndexWidth]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_done_q <= 1'b0;
    end else if (next_from_arriving) begin
      head_done_q <= done_arriving;
    end else begin
      head_done_q <= head_pop ? done_ahead : done_head;
    end
  end

  // Release the head entry
  // A token leaves at once. A read leaves one beat per cycle once its last
  // beat has been written, which the done flag records a cycle later.
  assign head_is_read = (head.tok.kind == TokRow);
  assign out_free     = !out_valid_q || rel_ready_i;
  assign release_go   = out_free && head_valid && (!head_is_read || head_done_q);
  assign release_read = release_go && head_is_read;
  assign head_pop     = release_go && release_last;

  // Q8 rows
  if (Cfg.quant) begin : gen_q8
    beat_t                row_last;
    logic                 q8_read;
    logic                 row_start;
    logic                 split_first;
    logic                 holds_last;
    logic                 joined_part;
    logic                 tail_part;
    q8_entry_t            q8_write;
    q8_entry_t            head_q8;
    logic                 lead_pending;
    logic                 lead_done_q;
    logic                 out_joined_q;
    logic      [Tags-1:0] tag_split_q;
    logic      [Tags-1:0] row_done_q;
    logic      [Tags-1:0] lead_err;
    logic      [Tags-1:0] next_unissued;
    logic      [Tags-1:0] next_done;
    logic      [Tags-1:0] next_err;

    // Classify the parts of a Q8 row
    // A split row's second part that holds only the row's last beat has
    // nothing left to release in order, so it takes a tag and a slot but no
    // queue entry, and the first part frees both tags.
    assign row_last = beat_t'(req_i.tok.row_beats >> 1);
    assign q8_read = req_is_read && req_i.tok.q8;
    assign row_start = q8_read && (req_i.tok.beat_base == '0);
    assign split_first = row_start && (req_last_beat != row_last);
    assign holds_last = q8_read && !split_first;
    assign joined_part = split_first && (req_i.beats == BeatCountWidth'(row_last));
    assign tail_part   = q8_read && (req_i.tok.beat_base != '0) && (req_i.beats == BeatCountWidth'(1));

    // Record where the row's last beat will land
    // Slots are allocated in order, so a split row's last slot is known at
    // the first part's issue.
    assign q8_write.lead = row_start;
    assign q8_write.joined = joined_part;
    assign q8_write.skip = holds_last || joined_part;
    assign q8_write.stop_beat = holds_last ? req_last_beat - beat_t'(1) : req_last_beat;
    assign q8_write.lead_slot = write_slot_q + slot_t'(row_last);

    assign queue_push = take && !tail_part;
    assign queue_write_word = {q8_write, queue_write_entry};

    assign head_q8 = q8_entry_t'(head_word[QueueWidth-1:EntryWidth]);

    // Mark the first parts of split rows
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_split_q <= '0;
      end else if (issue) begin
        tag_split_q[next_tag_q] <= split_first;
      end
    end

    // Flags of the tag above each tag
    for (genvar tag = 0; tag < Tags; tag++) begin : gen_next
      localparam int unsigned Next = (tag + 1) % Tags;

      assign next_unissued[tag] = (next_tag_q == tag_t'(Next));
      assign next_done[tag]     = tag_done_q[Next];
      assign next_err[tag]      = tag_err_q[Next];
    end

    // Register the completion of each row
    // A split row is complete once both of its tags are done. Tags are taken
    // in order and the second part is the next read issued, so the tag above
    // a split first part holds that second part once the allocator has moved
    // past it. The flag lags the done flags by a cycle, and release looks up
    // its next value for the next head a cycle ahead, as in the bf16 build.
    always_comb begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (issue && (next_tag_q == tag_t'(tag))) begin
          done_next[tag] = 1'b0;
        end else begin
          done_next[tag] = tag_done_q[tag]
              && (!tag_split_q[tag] || (!next_unissued[tag] && next_done[tag]));
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_done_q <= '0;
      end else begin
        row_done_q <= done_next;
      end
    end

    // Take the last beat's error from the read that holds it
    for (genvar tag = 0; tag < Tags; tag++) begin : gen_lead_err
      assign lead_err[tag] = tag_split_q[tag] ? next_err[tag] : tag_err_q[tag];
    end

    // Release a Q8 row's last beat first, then the rest in order
    // The last beat is read from the slot recorded at issue while the running
    // slot stays on the row's first beat. The running slot steps over the last
    // slot once the part before it is done.
    assign lead_pending = head_q8.lead && !lead_done_q;
    assign head_done = row_done_q[head.tag];
    assign head_joined = head_q8.joined;
    assign release_last = !head_is_read || (!lead_pending && (release_beat_q == head_q8.stop_beat));
    assign release_addr = lead_pending ? head_q8.lead_slot : release_slot_q;
    assign release_beat = lead_pending ? beat_t'(head.tok.row_beats >> 1)
                                       : head.tok.beat_base + release_beat_q;
    assign release_err = head_is_read && (lead_pending ? lead_err[head.tag] : tag_err_q[head.tag]);
    assign release_size = beat_count_t'(head.last_beat) + beat_count_t'(1)
                          + beat_count_t'(head_q8.joined);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_beat_q <= '0;
        release_slot_q <= '0;
        lead_done_q    <= 1'b0;
      end else if (release_read) begin
        if (lead_pending) begin
          lead_done_q <= 1'b1;
        end else begin
          release_beat_q <= release_last ? '0 : release_beat_q + beat_t'(1);
          release_slot_q <= release_slot_q + slot_t'(1) + slot_t'(release_last && head_q8.skip);
          if (release_last) begin
            lead_done_q <= 1'b0;
          end
        end
      end
    end

    // Free a joined tail tag with the part before it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_joined_q <= 1'b0;
      end else if (out_free && release_go) begin
        out_joined_q <= head_q8.joined;
      end
    end

    assign out_joined = out_joined_q;
  end else begin : gen_bf16
    assign queue_push       = take;
    assign queue_write_word = queue_write_entry;

    assign head_done        = tag_done_q[head.tag];
    assign head_joined      = 1'b0;
    assign release_last     = !head_is_read || (release_beat_q == head.last_beat);
    assign release_addr     = release_slot_q;
    assign release_beat     = head.tok.beat_base + release_beat_q;
    assign release_err      = head_is_read && tag_err_q[head.tag];
    assign release_size     = beat_count_t'(head.last_beat) + beat_count_t'(1);
    assign out_joined       = 1'b0;

    // Form the done flags' next values, as the flags take them
    always_comb begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (issue && (next_tag_q == tag_t'(tag))) begin
          done_next[tag] = 1'b0;
        end else begin
          done_next[tag] = tag_done_q[tag]
              || (write_valid_q && write_last_q && (write_tag_q == tag_t'(tag)));
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_beat_q <= '0;
        release_slot_q <= '0;
      end else if (release_read) begin
        release_beat_q <= release_last ? '0 : release_beat_q + beat_t'(1);
        release_slot_q <= release_slot_q + slot_t'(1);
      end
    end
  end

  // Hold the released entry beside the buffer output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_tok_q   <= '0;
      out_beat_q  <= '0;
      out_err_q   <= 1'b0;
      out_frees_q <= 1'b0;
      out_tag_q   <= '0;
      out_size_q  <= '0;
    end else if (out_free) begin
      out_valid_q <= release_go;
      if (release_go) begin
        out_tok_q   <= head.tok;
        out_beat_q  <= release_beat;
        out_err_q   <= release_err;
        out_frees_q <= release_read && release_last;
        out_tag_q   <= head.tag;
        out_size_q  <= release_size;
      end
    end
  end

  // Free the tag and its beats once the last beat is taken
  assign tag_freed   = rel_valid_o && rel_ready_i && out_frees_q;
  assign beats_freed = out_size_q;

  assign rel_valid_o = out_valid_q;
  assign rel_o.data  = buffer_read_data;
  assign rel_o.beat  = out_beat_q;
  assign rel_o.err   = out_err_q;
  assign rel_o.tok   = out_tok_q;

  // Drop the version hold after a job end leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      drop_slot_q  <= '0;
    end else begin
      drop_valid_q <= rel_valid_o && rel_ready_i && (out_tok_q.kind == TokJobEnd);
      drop_slot_q  <= out_tok_q.job;
    end
  end

  assign drop_valid_o = drop_valid_q;
  assign drop_slot_o  = drop_slot_q;

  // Assertions

  // Counters wrap at powers of two, and the structs carry package widths
  if ((Tags & (Tags - 1)) != 0 || (Ids & (Ids - 1)) != 0 || (Beats & (Beats - 1)) != 0
      || (QueueDepth & (QueueDepth - 1)) != 0 || Tags % Ids != 0 || Ids > NumRowIds
      || Beats < MaxRowBeats || Cfg.num_jobs != NumJobs) begin : gen_cfg_check
    $error("ion_rob: configuration does not match the package widths");
  end

`ifndef SYNTHESIS

  // Shadow state, for checks only
  localparam int unsigned ReleaseStallLimit = 4;

  logic        [ Tags-1:0] tag_live_q;
  logic        [Beats-1:0] slot_written_q;
  tag_t                    release_tag_q;
  slot_t                   r_offset;
  beat_count_t             beats_live_q;
  logic        [      2:0] release_stall_q;
  logic                    release_owed;

  // A unit is owed while an entry waits, the consumer is ready and the head is not a read
  // whose beats are still out
  assign release_owed = rel_ready_i
      && ((free_entries_q != AllEntries) || queue_data_valid_q || head_valid || out_valid_q)
      && !(head_valid && head_is_read && !head_done && !out_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_live_q    <= '0;
      release_stall_q <= '0;
    end else begin
      beats_live_q <= beats_live_q + (issue ? beat_count_t'(req_i.beats) : '0)
          - (tag_freed ? beats_freed : '0);
      if (release_owed && !rel_valid_o) begin
        release_stall_q <= release_stall_q + 3'd1;
      end else begin
        release_stall_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q     <= '0;
      slot_written_q <= '0;
      release_tag_q  <= '0;
    end else begin
      if (issue) begin
        tag_live_q[next_tag_q] <= 1'b1;
      end
      if (tag_freed) begin
        tag_live_q[out_tag_q] <= 1'b0;
      end
      if (tag_freed && out_joined) begin
        tag_live_q[out_tag_q+tag_t'(1)] <= 1'b0;
      end
      if (release_read && release_last) begin
        release_tag_q <= release_tag_q + tag_t'(1) + tag_t'(head_joined);
      end
      if (write_valid_q) begin
        slot_written_q[write_addr_q] <= 1'b1;
      end
      if (release_read) begin
        slot_written_q[release_addr] <= 1'b0;
      end
    end
  end

  assign r_offset = write_slot_q - r_slot - slot_t'(1);

  // Tags retire once, in issue order
  ion_rob_issue_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !tag_live_q[next_tag_q])
  else $error("ion_rob: tag %0d issued while outstanding", next_tag_q);

  ion_rob_retire_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tag_freed |-> tag_live_q[out_tag_q])
  else $error("ion_rob: tag %0d retired while not outstanding", out_tag_q);

  ion_rob_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) release_read |-> head.tag == release_tag_q)
  else $error("ion_rob: tag %0d released, expected tag %0d", head.tag, release_tag_q);

  ion_rob_tag_field :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> head.tag == head_word[TagLow+:TagIndexWidth])
  else $error("ion_rob: tag field of the queue word is not where the lookup reads it");

  ion_rob_head_done :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_done_q == head_done)
  else $error("ion_rob: registered done flag of tag %0d differs from its lookup", head.tag);

  ion_rob_release_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_read |-> tag_done_q[head.tag] && slot_written_q[release_addr])
  else $error("ion_rob: beat of tag %0d released before it returned", head.tag);

  ion_rob_tags_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_tags_q) + $countones(
      tag_live_q
  ) == Tags)
  else $error("ion_rob: %0d tags free with %0d outstanding", free_tags_q, $countones(tag_live_q));

  ion_rob_beats_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(free_beats_q) + 32'(beats_live_q) == Beats)
  else $error("ion_rob: %0d beats free with %0d reserved", free_beats_q, beats_live_q);

  // A complete head leaves without waiting while the consumer is ready
  ion_rob_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(release_stall_q) < ReleaseStallLimit)
  else $error("ion_rob: no release for %0d cycles with a complete head", release_stall_q);

  // Returning beats land in their own reserved slots
  ion_rob_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_r_valid_i |-> row_r_i.id < IdWidth'(Ids) && tag_live_q[r_tag] && !tag_done_q[r_tag])
  else $error("ion_rob: beat on ID %0d with no outstanding tag", row_r_i.id);

  ion_rob_r_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_r_valid_i |-> beat_count_t'(r_offset) < AllBeats - free_beats_q)
  else $error("ion_rob: beat of tag %0d lands in unreserved slot %0d", r_tag, r_slot);

  ion_rob_r_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) row_r_valid_i |-> !slot_written_q[r_slot])
  else $error("ion_rob: beat of tag %0d overwrites slot %0d before release", r_tag, r_slot);

  ion_rob_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_r_valid_i |-> row_r_i.last == r_last)
  else $error("ion_rob: RLAST of tag %0d disagrees with its length", r_tag);

  // Requests are well formed
  ion_rob_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i && req_is_read |->
    req_i.beats != '0 && req_i.beats <= BeatCountWidth'(MaxRowBeats))
  else $error("ion_rob: read of %0d beats", req_i.beats);

  ion_rob_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("ion_rob: request changed before it was taken");

  // Outputs hold until taken
  ion_rob_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_ar_valid_o && !row_ar_ready_i |=> row_ar_valid_o && $stable(
      row_ar_o
  ))
  else $error("ion_rob: AR changed before it was taken");

  ion_rob_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ))
  else $error("ion_rob: release changed before it was taken");

  // Counters stay in range
  ion_rob_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_tags_q <= AllTags && free_beats_q <= AllBeats && free_entries_q <= AllEntries)
  else $error("ion_rob: free count out of range");

  ion_rob_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_data_valid_q |-> prefetch_in_ready)
  else $error("ion_rob: read-ahead full when queue data arrived");

  ion_rob_ready_after_reset :
  assert property (@(posedge clk) !live_q |-> !req_ready_o)
  else $error("ion_rob: ready before the first cycle out of reset");

  // Q8 rows
  // Each property is a single expression, so that the proofs can take it as it is.
  if (Cfg.quant) begin : gen_q8_checks
    slot_t row_slot_q      [Tags];
    logic  pair_open_q;
    beat_t pair_base_q;
    logic  row_open_q;
    beat_t row_next_q;
    beat_t row_open_last_q;
    beat_t req_row_last;
    beat_t head_row_last;
    slot_t head_row_slot;
    beat_t rel_row_last;
    logic  rel_q8;

    // Whether every slot of a row holds its returned beat
    function automatic logic row_arrived(input logic [Beats-1:0] written, input slot_t first,
                                         input beat_t last);
      for (int unsigned beat = 0; beat < MaxRowBeats; beat++) begin
        if (beat_t'(beat) <= last && !written[first+slot_t'(beat)]) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    assign req_row_last  = beat_t'(req_i.tok.row_beats >> 1);
    assign head_row_last = beat_t'(head.tok.row_beats >> 1);
    assign head_row_slot = row_slot_q[head.tag];
    assign rel_row_last  = beat_t'(rel_o.tok.row_beats >> 1);
    assign rel_q8        = (rel_o.tok.kind == TokRow) && rel_o.tok.q8;

    // Record each row's first slot, the open split pair and the open released row
    always_ff @(posedge clk) begin
      if (issue) begin
        row_slot_q[next_tag_q] <= write_slot_q - slot_t'(req_i.tok.beat_base);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_open_q     <= 1'b0;
        pair_base_q     <= '0;
        row_open_q      <= 1'b0;
        row_next_q      <= '0;
        row_open_last_q <= '0;
      end else begin
        if (take && req_is_read && req_i.tok.q8) begin
          pair_open_q <= !pair_open_q && (req_last_beat != req_row_last);
          pair_base_q <= beat_t'(req_i.beats);
        end
        if (rel_valid_o && rel_ready_i && rel_q8) begin
          if (!row_open_q) begin
            row_open_q      <= 1'b1;
            row_next_q      <= '0;
            row_open_last_q <= rel_row_last;
          end else if (row_next_q + beat_t'(1) == row_open_last_q) begin
            row_open_q <= 1'b0;
          end else begin
            row_next_q <= row_next_q + beat_t'(1);
          end
        end
      end
    end

    // Requests follow the split rule
    ion_rob_q8_row_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(req_valid_i && req_is_read && req_i.tok.q8 && !pair_open_q)
      || (req_i.tok.beat_base == '0 && req_last_beat <= req_row_last
          && req_i.tok.row_beats >= 5'd4 && req_i.tok.row_beats <= 5'(MaxRowBeats)))
    else
      $error(
          "ion_rob: Q8 read of %0d beats at beat %0d in a row of %0d groups",
          req_i.beats,
          req_i.tok.beat_base,
          req_i.tok.row_beats
      );

    ion_rob_q8_split_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(req_valid_i && pair_open_q)
      || (req_is_read && req_i.tok.q8 && req_i.tok.beat_base == pair_base_q
          && 5'(req_i.tok.beat_base) + 5'(req_last_beat) == 5'(req_row_last)))
    else $error("ion_rob: second part of a split Q8 row expected at beat %0d", pair_base_q);

    // A row's first release is its last beat, taken once the whole row is in the buffer
    ion_rob_q8_lead_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(release_read && gen_q8.lead_pending)
      || release_addr == head_row_slot + slot_t'(head_row_last))
    else $error("ion_rob: last beat of tag %0d read from slot %0d", head.tag, release_addr);

    ion_rob_q8_row_arrived :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(release_read && gen_q8.lead_pending)
      || row_arrived(
        slot_written_q, head_row_slot, head_row_last
    ))
    else $error("ion_rob: Q8 row of tag %0d released before all its beats arrived", head.tag);

    ion_rob_q8_last_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_valid_o && rel_q8 && !row_open_q) || rel_o.beat == rel_row_last)
    else $error("ion_rob: Q8 row opened with beat %0d, not its last beat", rel_o.beat);

    // The other beats follow in order, each once, with nothing between them
    ion_rob_q8_beat_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_valid_o && row_open_q)
      || (rel_q8 && rel_row_last == row_open_last_q && rel_o.beat == row_next_q))
    else $error("ion_rob: beat %0d released where Q8 beat %0d was due", rel_o.beat, row_next_q);

    // Every beat is free once every tag is, so no row's beats leak
    ion_rob_q8_beats_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_tags_q != AllTags || free_beats_q == AllBeats)
    else $error("ion_rob: %0d beats free with every tag free", free_beats_q);

    // A joined tail tag is outstanding when it is freed with its first part
    ion_rob_q8_joined_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(tag_freed && out_joined) || tag_live_q[out_tag_q+tag_t'(1)])
    else $error("ion_rob: tail tag after tag %0d freed while not outstanding", out_tag_q);
  end
`endif

endmodule
