// PQ reader data buffer and in-order release

module ion_pq_reader_release
  import ion_pq_pkg::*;
  import ion_pq_reader_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 push_valid,
    input  rd_entry_t                            push_entry,
    output logic       [BeatCountWidth-1:0]      free_beats,
    output logic                                 tag_free,
    output logic                                 entry_free,
    output logic       [   DataIdWidth-1:0]      next_id,
    input  logic                                 data_r_valid,
    input  pq_rd_rsp_t                           data_r,
    input  pq_shape_t  [         Slots-1:0]      shape,
    input  pq_status_t [         Slots-1:0]      status,
    output logic                                 err_valid,
    output logic       [     SlotWidth-1:0]      err_slot,
    output pq_kind_e                             err_kind,
    output logic                                 end_valid,
    output logic       [     SlotWidth-1:0]      end_slot,
    output pq_beat_t                             rel,
    output logic                                 lut_in_valid,
    input  logic                                 lut_in_ready,
    output logic                                 scan_in_valid,
    input  logic                                 lut_done,
    input  logic       [     ItemSlots-1:0][1:0] credit_return
);

  // Entries read ahead of release, enough to cover the queue read latency
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = idx_width(PrefetchDepth + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [DataIdWidth-1:0] id_index_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [BufAddrWidth-1:0] buf_addr_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [TagCountWidth-1:0] tag_count_t;
  typedef logic [EntryAddrWidth-1:0] entry_addr_t;
  typedef logic [EntryCountWidth-1:0] entry_count_t;
  typedef logic [QueueCountWidth-1:0] credit_t;

  localparam int unsigned EntryWidth = $bits(rd_entry_t);

  // Allocation
  logic                                  push_burst;
  beat_count_t                           push_beats;
  tag_t                                  next_tag_q;
  buf_addr_t                             alloc_addr_q;
  entry_addr_t                           entry_write_q;
  beat_count_t                           free_beats_q;
  tag_count_t                            free_tags_q;
  entry_count_t                          free_entries_q;

  // Per-tag state
  buf_addr_t                             tag_base_q         [   Tags];
  len_t                                  tag_len_q          [   Tags];
  logic         [         SlotWidth-1:0] tag_slot_q         [   Tags];
  pq_kind_e                              tag_kind_q         [   Tags];

  // Return
  id_index_t                             r_id;
  lane_t                                 lane_q             [DataIds];
  len_t                                  arrive_beat_q      [DataIds];
  tag_t                                  r_tag;
  len_t                                  r_beat;
  buf_addr_t                             r_addr;
  logic                                  r_last;

  // Buffer write stage
  logic                                  write_valid_q;
  buf_addr_t                             write_addr_q;
  logic         [         DataWidth-1:0] write_data_q;
  logic                                  write_err_q;
  logic         [         SlotWidth-1:0] write_slot_q;
  pq_kind_e                              write_kind_q;
  logic         [          BufBeats-1:0] written_q;

  // Release queue and its read-ahead
  entry_addr_t                           entry_read_q;
  logic                                  entry_read;
  logic                                  entry_data_valid_q;
  logic         [        EntryWidth-1:0] entry_read_data;
  logic                                  prefetch_in_ready;
  logic         [PrefetchCountWidth-1:0] prefetch_count;
  logic                                  head_valid;
  rd_entry_t                             head;
  logic                                  head_pop;

  // Release
  len_t                                  read_beat_q;
  buf_addr_t                             read_addr_q;
  buf_addr_t                             buffer_read_addr_q;
  buf_addr_t                             read_next_q;
  buf_addr_t                             next_read_addr;
  logic                                  arrived_q;
  pq_shape_t                             head_shape;
  pq_status_t                            head_status;
  logic                                  head_token;
  logic                                  head_codes;
  logic                                  bubble;
  logic                                  arrived;
  logic                                  burst_end;
  logic         [         ItemSlots-1:0] live_mask;
  logic                                  credits_ok;
  logic                                  out_free;
  logic                                  go_bubble;
  logic                                  go_beat;
  logic                                  go_token;
  logic                                  free_slot;
  logic                                  load_out;
  run_t                                  head_beat;
  pq_tag_t                               head_tag;
  logic                                  out_valid_q;
  pq_tag_t                               out_tag_q;
  logic                                  out_lut;
  logic         [         DataWidth-1:0] buffer_read_data;
  logic                                  gate_q;
  credit_t      [         ItemSlots-1:0] credits_q;

  // Allocate tags, buffer slots and queue entries in issue order
  // Free counts are registers, so a slot that release frees is reused in
  // the next cycle at the earliest.
  assign push_burst = push_valid && (push_entry.kind != KindEnd);
  assign push_beats = beat_count_t'(push_entry.len) + beat_count_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q     <= '0;
      alloc_addr_q   <= '0;
      entry_write_q  <= '0;
      free_beats_q   <= beat_count_t'(BufBeats);
      free_tags_q    <= tag_count_t'(Tags);
      free_entries_q <= entry_count_t'(Entries);
    end else begin
      if (push_burst) begin
        next_tag_q   <= next_tag_q + tag_t'(1);
        alloc_addr_q <= alloc_addr_q + buf_addr_t'(push_beats);
      end
      if (push_valid) begin
        entry_write_q <= entry_write_q + entry_addr_t'(1);
      end
      free_beats_q <= free_beats_q - (push_burst ? push_beats : '0) + beat_count_t'(free_slot);
      free_tags_q <= free_tags_q - tag_count_t'(push_burst) + tag_count_t'(free_slot && burst_end);
      free_entries_q <= free_entries_q - entry_count_t'(push_valid) + entry_count_t'(entry_read);
    end
  end

  assign free_beats = free_beats_q;
  assign tag_free   = (free_tags_q != '0);
  assign entry_free = (free_entries_q != '0);
  assign next_id    = next_tag_q[DataIdWidth-1:0];

  always_ff @(posedge clk) begin
    if (push_burst) begin
      tag_base_q[next_tag_q] <= alloc_addr_q;
      tag_len_q[next_tag_q]  <= push_entry.len;
      tag_slot_q[next_tag_q] <= push_entry.slot;
      tag_kind_q[next_tag_q] <= push_entry.kind;
    end
  end

  // Find the slot of a returning beat
  // Tag t uses ID t mod 8, so the oldest outstanding tag of an ID is its
  // lane counter above the ID bits.
  assign r_id   = data_r.id[DataIdWidth-1:0];
  assign r_tag  = {lane_q[r_id], r_id};
  assign r_beat = arrive_beat_q[r_id];
  assign r_addr = tag_base_q[r_tag] + buf_addr_t'(r_beat);
  assign r_last = (r_beat == tag_len_q[r_tag]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < DataIds; id++) begin
        lane_q[id]        <= '0;
        arrive_beat_q[id] <= '0;
      end
    end else if (data_r_valid) begin
      if (r_last) begin
        lane_q[r_id]        <= lane_q[r_id] + lane_t'(1);
        arrive_beat_q[r_id] <= '0;
      end else begin
        arrive_beat_q[r_id] <= arrive_beat_q[r_id] + len_t'(1);
      end
    end
  end

  // Register the buffer write
  // The slot lookup behind the returning ID leaves no time to reach every
  // tile of the buffer in the same cycle, so the write takes a cycle more.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_addr_q  <= '0;
      write_err_q   <= 1'b0;
      write_slot_q  <= '0;
      write_kind_q  <= KindQuery;
    end else begin
      write_valid_q <= data_r_valid;
      if (data_r_valid) begin
        write_addr_q <= r_addr;
        write_err_q  <= data_r.resp[1];
        write_slot_q <= tag_slot_q[r_tag];
        write_kind_q <= tag_kind_q[r_tag];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_r_valid) begin
      write_data_q <= data_r.data;
    end
  end

  // Mark the job on a failed beat
  // The mark and the written flag are set at the same edge, so the failed
  // beat itself is always released as a bubble.
  assign err_valid = write_valid_q && write_err_q;
  assign err_slot  = write_slot_q;
  assign err_kind  = write_kind_q;

  // Data buffer
  ion_ram_1r1w #(
      .Depth(BufBeats),
      .Width(DataWidth)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_valid_q),
      .wr_addr(write_addr_q),
      .wr_data(write_data_q),
      .rd_en  (go_beat),
      .rd_addr(buffer_read_addr_q),
      .rd_data(buffer_read_data)
  );

  // Track which slots hold a beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (write_valid_q) begin
        written_q[write_addr_q] <= 1'b1;
      end
      if (free_slot) begin
        written_q[read_addr_q] <= 1'b0;
      end
    end
  end

  // Release queue
  ion_ram_1r1w #(
      .Depth(Entries),
      .Width(EntryWidth)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_valid),
      .wr_addr(entry_write_q),
      .wr_data(push_entry),
      .rd_en  (entry_read),
      .rd_addr(entry_read_q),
      .rd_data(entry_read_data)
  );

  // Read the queue ahead of release
  // A read starts only while the read-ahead has room for it and for the
  // read already under way, so the read-ahead never refuses queue data.
  assign entry_read = (free_entries_q != entry_count_t'(Entries))
                      && (PrefetchCountWidth'(entry_data_valid_q) + prefetch_count
                          < PrefetchCountWidth'(PrefetchDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_read_q       <= '0;
      entry_data_valid_q <= 1'b0;
    end else begin
      entry_data_valid_q <= entry_read;
      if (entry_read) begin
        entry_read_q <= entry_read_q + entry_addr_t'(1);
      end
    end
  end

  ion_fifo #(
      .data_t(rd_entry_t),
      .Depth (PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_data_valid_q),
      .in_ready (prefetch_in_ready),
      .in_data  (rd_entry_t'(entry_read_data)),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (prefetch_count)
  );

  // Decide the release of the head
  // A beat of a marked job is freed without being passed on. Query and
  // codebook beats wait for the builder; code beats and end tokens wait for
  // the builder's last LUT write of the job, and code beats for a credit of
  // every candidate queue they fill.
  assign head_shape  = shape[head.slot];
  assign head_status = status[head.slot];
  assign head_token  = (head.kind == KindEnd);
  assign head_codes  = (head.kind == KindCodes);
  assign bubble      = (head_status != '0);
  assign arrived     = arrived_q;
  assign burst_end   = (read_beat_q == head.len);
  assign live_mask   = live_slots(head_shape.sub);

  always_comb begin
    credits_ok = 1'b1;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      if (live_mask[queue] && credits_q[queue] == '0) begin
        credits_ok = 1'b0;
      end
    end
  end

  assign out_lut = (out_tag_q.kind == KindQuery) || (out_tag_q.kind == KindCodebook);
  assign out_free = !out_valid_q || !out_lut || lut_in_ready;
  assign go_bubble = head_valid && !head_token && bubble && arrived;
  assign go_beat   = head_valid && !head_token && !bubble && arrived && out_free
                     && (!head_codes || (!gate_q && credits_ok));
  assign go_token = head_valid && head_token && out_free && !gate_q;
  assign free_slot = go_bubble || go_beat;
  assign load_out = go_beat || go_token;
  assign head_pop = go_token || (free_slot && burst_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= '0;
      read_addr_q <= '0;
      read_next_q <= buf_addr_t'(1);
    end else if (free_slot) begin
      read_beat_q <= burst_end ? '0 : read_beat_q + len_t'(1);
      read_addr_q <= read_next_q;
      read_next_q <= read_next_q + buf_addr_t'(1);
    end
  end

  // Copy the read address for the data buffer
  // The address pins of the buffer's sixteen tiles are a heavy load, so they
  // take a register of their own, which synthesis keeps apart.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_read_addr_q <= '0;
    end else if (free_slot) begin
      buffer_read_addr_q <= read_next_q;
    end
  end

  // Look up whether the next slot to release holds its beat, a cycle ahead
  // The flag of the current slot and of the one after it are read from
  // registers, so the release decision waits on neither lookup. A beat
  // written at this edge is caught by its address.
  assign next_read_addr = free_slot ? read_next_q : read_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= 1'b0;
    end else begin
      arrived_q <= (free_slot ? written_q[read_next_q] : written_q[read_addr_q])
                   || (write_valid_q && write_addr_q == next_read_addr);
    end
  end

  // Form the tag of the released beat
  assign head_beat = head.beat + run_t'(read_beat_q);

  always_comb begin
    head_tag       = '0;
    head_tag.kind  = head.kind;
    head_tag.slot  = head.slot;
    head_tag.shape = head_shape;
    if (head_token) begin
      head_tag.status = head_status;
    end else begin
      head_tag.first = head.first && (read_beat_q == '0);
      head_tag.last  = head.last && burst_end;
      head_tag.beat  = head_beat[BeatIdxWidth-1:0];
      if (head_codes) begin
        head_tag.seg = head.seg;
        head_tag.pos = beat_pos(head_beat, head_shape.sub);
        head_tag.items = (head.seg_end && burst_end) ? ItemsWidth'(head.tail) :
            beat_items(head_shape.sub);
      end
    end
  end

  // Hold the released beat beside the buffer output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
    end else if (out_free) begin
      out_valid_q <= load_out;
      if (load_out) begin
        out_tag_q <= head_tag;
      end
    end
  end

  assign rel.data      = buffer_read_data;
  assign rel.tag       = out_tag_q;
  assign lut_in_valid  = out_valid_q && out_lut;
  assign scan_in_valid = out_valid_q && !out_lut;
  assign end_valid     = go_token;
  assign end_slot      = head.slot;

  // Hold code beats from the codebook's last beat until its LUT writes retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= 1'b0;
    end else if (go_beat && head.kind == KindCodebook && head_tag.last) begin
      gate_q <= 1'b1;
    end else if (lut_done) begin
      gate_q <= 1'b0;
    end
  end

  // Count the free entries of each candidate queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= {ItemSlots{credit_t'(QueueDepth)}};
    end else begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        credits_q[queue] <= credits_q[queue]
                            - credit_t'(go_beat && head_codes && live_mask[queue])
                            + credit_t'(credit_return[queue]);
      end
    end
  end

  // Assertions

  // Counters wrap at powers of two
  if ((Tags & (Tags - 1)) != 0 || (BufBeats & (BufBeats - 1)) != 0
      || (Entries & (Entries - 1)) != 0 || Tags % DataIds != 0) begin : gen_cfg_check
    $error("ion_pq_reader_release: sizes must be powers of two");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Shadow state, for checks only
  localparam int unsigned HeadStallLimit = 4;

  logic        [Tags-1:0] tag_live_q;
  tag_t                   release_tag_q;
  beat_count_t            beats_live_q;
  buf_addr_t              r_offset;
  logic        [     2:0] head_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q    <= '0;
      release_tag_q <= '0;
      beats_live_q  <= '0;
      head_stall_q  <= '0;
    end else begin
      if (push_burst) begin
        tag_live_q[next_tag_q] <= 1'b1;
      end
      if (free_slot && burst_end) begin
        tag_live_q[release_tag_q] <= 1'b0;
        release_tag_q <= release_tag_q + tag_t'(1);
      end
      beats_live_q <= beats_live_q + (push_burst ? push_beats : '0) - beat_count_t'(free_slot);
      if (!head_valid && (free_entries_q != entry_count_t'(Entries) || entry_data_valid_q)) begin
        head_stall_q <= head_stall_q + 3'd1;
      end else begin
        head_stall_q <= '0;
      end
    end
  end

  assign r_offset = alloc_addr_q - r_addr - buf_addr_t'(1);

  // Tags and slots are reserved at issue and never over-reserved
  ion_pq_reader_release_tag_free :
  assert property (push_burst |-> !tag_live_q[next_tag_q] && free_tags_q != '0)
  else $error("ion_pq_reader_release: tag %0d issued while outstanding", next_tag_q);

  ion_pq_reader_release_beats_free :
  assert property (push_burst |-> push_beats <= free_beats_q)
  else $error("ion_pq_reader_release: %0d beats issued with %0d free", push_beats, free_beats_q);

  ion_pq_reader_release_entry_free :
  assert property (push_valid |-> free_entries_q != '0)
  else $error("ion_pq_reader_release: queue entry pushed while full");

  ion_pq_reader_release_beats_accounted :
  assert property (32'(free_beats_q) + 32'(beats_live_q) == BufBeats)
  else
    $error("ion_pq_reader_release: %0d beats free with %0d reserved", free_beats_q, beats_live_q);

  ion_pq_reader_release_tags_accounted :
  assert property (32'(free_tags_q) + $countones(tag_live_q) == Tags)
  else
    $error(
        "ion_pq_reader_release: %0d tags free with %0d outstanding",
        free_tags_q,
        $countones(
            tag_live_q
        )
    );

  ion_pq_reader_release_counts :
  assert property (32'(free_beats_q) <= BufBeats && 32'(free_tags_q) <= Tags
                   && 32'(free_entries_q) <= Entries)
  else $error("ion_pq_reader_release: free count out of range");

  // Every returning beat lands once, in its own reserved slot
  ion_pq_reader_release_r_outstanding :
  assert property (data_r_valid |-> data_r.id < IdWidth'(DataIds) && tag_live_q[r_tag])
  else $error("ion_pq_reader_release: beat on ID %0d with no read outstanding", data_r.id);

  ion_pq_reader_release_r_reserved :
  assert property (data_r_valid |->
    beat_count_t'(r_offset) < beat_count_t'(BufBeats) - free_beats_q)
  else $error("ion_pq_reader_release: beat of tag %0d lands in unreserved slot %0d", r_tag, r_addr);

  ion_pq_reader_release_r_unwritten :
  assert property (data_r_valid |-> !written_q[r_addr]
                   && !(write_valid_q && write_addr_q == r_addr))
  else $error("ion_pq_reader_release: beat of tag %0d lands on held slot %0d", r_tag, r_addr);

  ion_pq_reader_release_r_last :
  assert property (data_r_valid |-> data_r.last == r_last)
  else $error("ion_pq_reader_release: RLAST of tag %0d disagrees with its length", r_tag);

  ion_pq_reader_release_buffer_addr :
  assert property (buffer_read_addr_q == read_addr_q)
  else $error("ion_pq_reader_release: buffer read address copy differs from slot %0d", read_addr_q);

  // Release is in issue order, only of beats that arrived
  ion_pq_reader_release_arrived_ahead :
  assert property (arrived_q == written_q[read_addr_q] && read_next_q == read_addr_q + 1'b1)
  else
    $error(
        "ion_pq_reader_release: arrival flag of slot %0d disagrees with the buffer", read_addr_q
    );

  ion_pq_reader_release_arrived :
  assert property (free_slot |-> written_q[read_addr_q] && !head_token)
  else $error("ion_pq_reader_release: slot %0d released before its beat arrived", read_addr_q);

  ion_pq_reader_release_order :
  assert property (free_slot |->
    tag_live_q[release_tag_q] && tag_base_q[release_tag_q] + buf_addr_t'(read_beat_q) == read_addr_q
    && tag_len_q[release_tag_q] == head.len)
  else $error("ion_pq_reader_release: slot %0d released out of issue order", read_addr_q);

  ion_pq_reader_release_one :
  assert property ($onehot0({go_bubble, go_beat, go_token}))
  else $error("ion_pq_reader_release: two releases in one cycle");

  // Interlocks
  ion_pq_reader_release_gate :
  assert property (load_out && (head_codes || head_token) |-> !gate_q)
  else $error("ion_pq_reader_release: code beat or end token released before lut_done");

  ion_pq_reader_release_lut_done :
  assert property (lut_done |-> gate_q)
  else $error("ion_pq_reader_release: lut_done with no codebook waiting");

  ion_pq_reader_release_credit :
  assert property (go_beat && head_codes |-> credits_ok)
  else $error("ion_pq_reader_release: code beat released without credits");

  for (genvar queue = 0; queue < ItemSlots; queue++) begin : gen_credit_checks
    ion_pq_reader_release_credit_range :
    assert property (32'(credits_q[queue]) <= QueueDepth && credit_return[queue] != 2'd3)
    else $error("ion_pq_reader_release: queue %0d has %0d credits", queue, credits_q[queue]);
  end

  // Outputs hold while the builder stalls
  ion_pq_reader_release_lut_stable :
  assert property (lut_in_valid && !lut_in_ready |=> lut_in_valid && $stable(rel))
  else $error("ion_pq_reader_release: beat changed before the builder took it");

  // The read-ahead keeps up
  ion_pq_reader_release_prefetch_room :
  assert property (entry_data_valid_q |-> prefetch_in_ready)
  else $error("ion_pq_reader_release: read-ahead full when queue data arrived");

  ion_pq_reader_release_head_progress :
  assert property (32'(head_stall_q) < HeadStallLimit)
  else $error("ion_pq_reader_release: queued entries not at the head for %0d cycles", head_stall_q);

  // Once the oldest read's next beat is in the buffer, it leaves within the
  // bound while the builder, the LUT interlock and the credits let it go. The
  // bound covers the queue read-ahead and an end token of each job slot
  // queued ahead of it.
  localparam int unsigned ReleaseStallLimit = 8;

  logic [3:0] release_stall_q;
  logic       release_open;

  always_comb begin
    release_open = tag_live_q[release_tag_q] && written_q[read_addr_q] && lut_in_ready && !gate_q;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      if (credits_q[queue] == '0) begin
        release_open = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_stall_q <= '0;
    end else if (release_open && !free_slot) begin
      release_stall_q <= release_stall_q + 4'd1;
    end else begin
      release_stall_q <= '0;
    end
  end

  ion_pq_reader_release_progress :
  assert property (32'(release_stall_q) < ReleaseStallLimit)
  else $error("ion_pq_reader_release: slot %0d held %0d cycles after its beat arrived",
              read_addr_q, release_stall_q);
`endif

endmodule
