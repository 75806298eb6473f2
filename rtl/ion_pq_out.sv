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
  localparam int unsigned EntryWidth = idx_width(Entries);
  localparam int unsigned PointerWidth = EntryWidth + 1;
  localparam int unsigned EntriesPerBeat = BeatBytes / ResultBytes;
  localparam int unsigned ColumnWidth = idx_width(EntriesPerBeat);
  localparam int unsigned WindowEntries = Cfg.id_reads;
  localparam int unsigned WindowRows = WindowEntries / EntriesPerBeat;
  localparam int unsigned RowWidth = idx_width(WindowRows);
  localparam int unsigned RowPointerWidth = RowWidth + 1;
  localparam int unsigned IndexWidth = RowWidth + ColumnWidth;
  localparam int unsigned RuleAddrWidth = SlotWidth + SegWidth;
  localparam int unsigned RuleWidth = $bits(pq_id_rule_t);
  localparam int unsigned ReqDepth = 8;
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned TrackCountWidth = $clog2(TrackDepth + 1);
  localparam int unsigned StartCountWidth = $clog2(NumSlots + 1);
  localparam int unsigned WordSelWidth = idx_width(BeatBytes / 4);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [RowPointerWidth-1:0] row_pointer_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Result as the buffer holds it
  typedef struct packed {
    logic [31:0]         score;
    logic [SegWidth-1:0] seg;
    logic [PosWidth-1:0] pos;
  } entry_t;

  // First entry of a job in the buffer
  typedef struct packed {
    pointer_t             pointer;
    logic [SlotWidth-1:0] slot;
  } start_t;

  // Identifier read waiting for its ID
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    index_t               index;
    logic [SlotWidth-1:0] slot;
  } id_req_t;

  // Identifier read in flight
  typedef struct packed {
    index_t                  index;
    logic [WordSelWidth-1:0] word;
    logic [SlotWidth-1:0]    slot;
  } id_track_t;

  // Result buffer
  pointer_t                                 write_pointer_q;
  pointer_t                                 read_pointer_q;
  logic                                     buffer_full;
  logic                                     buffer_filled;
  logic                                     take_result;
  entry_t                                   take_entry;
  entry_t                                   fetched;
  logic                                     start_push;
  logic                                     start_room;
  logic                                     start_valid;
  logic                                     start_pop;
  start_t                                   start_head;
  logic         [StartCountWidth-1:0]       start_count;

  // Resolver, stage 0: read the buffer and take a window entry
  logic                                     job_first;
  logic                                     opens_row;
  row_pointer_t                             alloc_row_q;
  logic         [       RowWidth-1:0]       open_row_q;
  logic         [    ColumnWidth-1:0]       fill_q;
  logic         [      SlotWidth-1:0]       slot_q;
  row_pointer_t                             rows_used;
  logic                                     row_room;
  logic         [  ReqCountWidth-1:0]       reads_ahead;
  logic                                     read_room;
  logic                                     resolve_go;
  index_t                                   entry_index;
  logic         [      SlotWidth-1:0]       entry_slot;

  // Stage 1: buffer data, rule read
  logic                                     fetch_valid_q;
  index_t                                   fetch_index_q;
  logic         [      SlotWidth-1:0]       fetch_slot_q;

  // Stage 2: rule data, identifier sums
  logic                                     lookup_valid_q;
  index_t                                   lookup_index_q;
  logic         [      SlotWidth-1:0]       lookup_slot_q;
  logic         [               31:0]       lookup_score_q;
  logic         [       PosWidth-1:0]       lookup_pos_q;
  logic         [      RuleWidth-1:0]       rule_bits;
  pq_id_rule_t                              rule;

  // Stage 3: place into the window
  logic                                     place_valid_q;
  index_t                                   place_index_q;
  logic         [      SlotWidth-1:0]       place_slot_q;
  logic         [               31:0]       place_score_q;
  logic         [               31:0]       place_id_q;
  logic                                     place_array_q;
  logic         [      AddrWidth-1:0]       place_addr_q;

  // Window
  logic         [               31:0]       window_score_q  [WindowEntries];
  logic         [               31:0]       window_id_q     [WindowEntries];
  logic         [  WindowEntries-1:0]       ready_q;
  logic         [  WindowEntries-1:0]       ready_set;
  logic         [  WindowEntries-1:0]       ready_clear;
  row_pointer_t                             take_row_q;
  logic         [ EntriesPerBeat-1:0]       row_ready;
  logic         [ EntriesPerBeat-1:0][31:0] row_scores;
  logic         [ EntriesPerBeat-1:0][31:0] row_ids;
  logic         [ EntriesPerBeat-1:0]       row_mask;
  logic                                     row_take;
  logic         [       NumSlots-1:0]       id_failed_q;

  // Identifier reads
  logic                                     req_push;
  logic                                     req_valid;
  logic                                     req_pop;
  id_req_t                                  req_head;
  logic         [  ReqCountWidth-1:0]       req_count;
  logic                                     id_ar_valid_q;
  pq_rd_req_t                               id_ar_q;
  logic         [        IdWidth-1:0]       next_id_q;
  logic         [        IdWidth-1:0]       id_index;
  logic         [      IdReadIds-1:0]       next_select;
  logic         [      IdReadIds-1:0]       track_push;
  logic         [      IdReadIds-1:0]       track_pop;
  logic         [      IdReadIds-1:0]       track_room;
  logic         [      IdReadIds-1:0]       track_valid;
  id_track_t                                track_head      [    IdReadIds];
  id_track_t                                track_new;
  id_track_t                                id_done;
  logic         [               31:0]       id_word;

  // Stage of a returned identifier
  logic                                     answer_valid_q;
  index_t                                   answer_index_q;
  logic         [      SlotWidth-1:0]       answer_slot_q;
  logic         [               31:0]       answer_word_q;
  logic                                     answer_failed_q;

  // Take results into the buffer in rank order
  assign buffer_full = (write_pointer_q[EntryWidth] != read_pointer_q[EntryWidth]) &&
      (write_pointer_q[EntryWidth-1:0] == read_pointer_q[EntryWidth-1:0]);
  assign buffer_filled = (write_pointer_q != read_pointer_q);
  assign result_ready = !buffer_full;
  assign take_result = result_valid && result_ready;
  assign take_entry = '{score: result.score, seg: result.seg, pos: result.pos};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (take_result) begin
      write_pointer_q <= write_pointer_q + pointer_t'(1);
    end
  end

  ion_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(entry_t))
  ) u_results (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (take_result),
      .wr_addr(write_pointer_q[EntryWidth-1:0]),
      .wr_data(take_entry),
      .rd_en  (resolve_go),
      .rd_addr(read_pointer_q[EntryWidth-1:0]),
      .rd_data(fetched)
  );

  // Note where each job starts
  // Every job in the buffer holds a slot, so the queue never fills
  assign start_push = take_result && (result.rank == '0);

  ion_fifo #(
      .data_t(start_t),
      .Depth (NumSlots)
  ) u_starts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_push),
      .in_ready (start_room),
      .in_data  ('{pointer: write_pointer_q, slot: result.slot}),
      .out_valid(start_valid),
      .out_ready(start_pop),
      .out_data (start_head),
      .count    (start_count)
  );

  // Read the next entry once its window row and its identifier read have room
  // A job's first entry opens a new row, so that each row holds one beat of one job. Every
  // stage between here and the request queue may push a read, so all of them count.
  assign job_first = start_valid && (start_head.pointer == read_pointer_q);
  assign opens_row = job_first || (fill_q == '0);
  assign rows_used = alloc_row_q - take_row_q;
  assign row_room = (rows_used != row_pointer_t'(WindowRows));
  assign reads_ahead = req_count + ReqCountWidth'(fetch_valid_q) + ReqCountWidth'(lookup_valid_q) +
      ReqCountWidth'(place_valid_q);
  assign read_room = (reads_ahead < ReqCountWidth'(ReqDepth));
  assign resolve_go = buffer_filled && (!opens_row || row_room) && read_room;
  assign start_pop = resolve_go && job_first;
  assign entry_index = opens_row ? {alloc_row_q[RowWidth-1:0], ColumnWidth'(0)} :
      {open_row_q, fill_q};
  assign entry_slot = job_first ? start_head.slot : slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
      alloc_row_q    <= '0;
      open_row_q     <= '0;
      fill_q         <= '0;
      slot_q         <= '0;
      fetch_valid_q  <= 1'b0;
    end else begin
      fetch_valid_q <= resolve_go;
      if (resolve_go) begin
        read_pointer_q <= read_pointer_q + pointer_t'(1);
        slot_q         <= entry_slot;
        if (opens_row) begin
          alloc_row_q <= alloc_row_q + row_pointer_t'(1);
          open_row_q  <= alloc_row_q[RowWidth-1:0];
          fill_q      <= ColumnWidth'(1);
        end else begin
          fill_q <= fill_q + ColumnWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resolve_go) begin
      fetch_index_q <= entry_index;
      fetch_slot_q  <= entry_slot;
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
      .rd_en  (fetch_valid_q),
      .rd_addr(RuleAddrWidth'({fetch_slot_q, fetched.seg})),
      .rd_data(rule_bits)
  );
  assign rule = pq_id_rule_t'(rule_bits);

  // Hold the entry while its rule is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      lookup_index_q <= fetch_index_q;
      lookup_slot_q  <= fetch_slot_q;
      lookup_score_q <= fetched.score;
      lookup_pos_q   <= fetched.pos;
    end
  end

  // Form the identifier or its read address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      place_index_q <= lookup_index_q;
      place_slot_q  <= lookup_slot_q;
      place_score_q <= lookup_score_q;
      place_id_q    <= rule.id_base + 32'(lookup_pos_q);
      place_array_q <= rule.id_array;
      place_addr_q  <= rule.id_addr + AddrWidth'({lookup_pos_q, 2'b00});
    end
  end

  // Window entries
  // An entry from an identifier base is resolved as it is placed, one from an identifier
  // array when its read returns. The two writes of a cycle never meet in one entry, because
  // a read is issued only after its entry is placed.
  always_ff @(posedge clk) begin
    if (place_valid_q) begin
      window_score_q[place_index_q] <= place_score_q;
      if (!place_array_q) window_id_q[place_index_q] <= place_id_q;
    end
    if (answer_valid_q) window_id_q[answer_index_q] <= answer_word_q;
  end

  always_comb begin
    ready_set = '0;
    if (place_valid_q && !place_array_q) ready_set[place_index_q] = 1'b1;
    if (answer_valid_q) ready_set[answer_index_q] = 1'b1;
  end

  always_comb begin
    ready_clear = '0;
    if (row_take) ready_clear[{take_row_q[RowWidth-1:0], ColumnWidth'(0)}+:EntriesPerBeat] = '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= '0;
      take_row_q <= '0;
    end else begin
      ready_q <= (ready_q & ~ready_clear) | ready_set;
      if (row_take) take_row_q <= take_row_q + row_pointer_t'(1);
    end
  end

  // Present the oldest row to the write-out
  always_comb begin
    for (int entry = 0; entry < EntriesPerBeat; entry++) begin
      row_ready[entry]  = ready_q[{take_row_q[RowWidth-1:0], ColumnWidth'(entry)}];
      row_scores[entry] = window_score_q[{take_row_q[RowWidth-1:0], ColumnWidth'(entry)}];
      row_ids[entry]    = window_id_q[{take_row_q[RowWidth-1:0], ColumnWidth'(entry)}];
    end
  end

  // Failed identifier reads of each job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_failed_q <= '0;
    end else begin
      if (slot_open_valid) id_failed_q[slot_open.slot] <= 1'b0;
      if (answer_valid_q && answer_failed_q) id_failed_q[answer_slot_q] <= 1'b1;
    end
  end

  // Identifier reads wait for an ID with room
  // The resolver keeps room for every read it has started, so the queue's ready is not needed
  assign req_push = place_valid_q && place_array_q;

  /* verilator lint_off PINCONNECTEMPTY */
  ion_fifo #(
      .data_t(id_req_t),
      .Depth (ReqDepth)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (),
      .in_data  ('{addr: place_addr_q, index: place_index_q, slot: place_slot_q}),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data (req_head),
      .count    (req_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign id_index = next_id_q - IdReadFirst;
  assign req_pop   = req_valid && (!id_ar_valid_q || id_ar_ready) &&
      ((track_room & next_select) != '0);
  assign track_new = '{index: req_head.index, word: req_head.addr[4:2], slot: req_head.slot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_ar_valid_q <= 1'b0;
      id_ar_q       <= '0;
      next_id_q     <= IdReadFirst;
    end else begin
      if (id_ar_valid && id_ar_ready) id_ar_valid_q <= 1'b0;
      if (req_pop) begin
        id_ar_valid_q <= 1'b1;
        id_ar_q.id <= next_id_q;
        id_ar_q.addr <= {req_head.addr[AddrWidth-1:5], 5'b0};
        id_ar_q.len <= '0;
        next_id_q     <= (next_id_q == IdReadFirst + IdWidth'(IdReadIds - 1)) ? IdReadFirst :
            next_id_q + IdWidth'(1);
      end
    end
  end

  assign id_ar_valid = id_ar_valid_q;
  assign id_ar       = id_ar_q;

  // Reads of one ID return in order, so each ID keeps its own queue of window entries
  for (genvar id = 0; id < IdReadIds; id++) begin : gen_track
    logic [TrackCountWidth-1:0] track_count;

    assign next_select[id] = (id_index == IdWidth'(id));
    assign track_push[id]  = req_pop && next_select[id];
    assign track_pop[id]   = id_r_valid && (id_r.id == IdReadFirst + IdWidth'(id));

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

  // Register the identifier before it lands in the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= id_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (id_r_valid) begin
      answer_index_q  <= id_done.index;
      answer_slot_q   <= id_done.slot;
      answer_word_q   <= id_word;
      answer_failed_q <= (id_r.resp != RespOkay);
    end
  end

  // Result bursts and completion records
  ion_pq_out_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_open_valid(slot_open_valid),
      .slot_open      (slot_open),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done           (done),
      .row_ready      (row_ready),
      .row_scores     (row_scores),
      .row_ids        (row_ids),
      .row_mask       (row_mask),
      .row_take       (row_take),
      .id_failed      (id_failed_q),
      .wr_aw_valid    (wr_aw_valid),
      .wr_aw_ready    (wr_aw_ready),
      .wr_aw          (wr_aw),
      .wr_w_valid     (wr_w_valid),
      .wr_w_ready     (wr_w_ready),
      .wr_w           (wr_w),
      .wr_b_valid     (wr_b_valid),
      .wr_b           (wr_b),
      .cpl_valid      (cpl_valid),
      .cpl            (cpl)
  );

  logic unused_bits;
  assign unused_bits = ^{track_valid, start_count, start_room, id_r.last, row_mask};

  // Assertions
  if ((WindowRows & (WindowRows - 1)) != 0 || WindowRows < 2) begin : gen_window_check
    $error("ion_pq_out: the window must hold a power of two of rows, at least two");
  end

  if ((Entries & (Entries - 1)) != 0) begin : gen_entries_check
    $error("ion_pq_out: the result buffer must hold a power of two of entries");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Follow each window entry and the rank of each result, for checks only
  logic [WindowEntries-1:0] placed_q;
  logic [             31:0] place_count_q;
  logic [             31:0] take_count_q;
  logic [             31:0] entry_order_q [WindowEntries];
  logic [       KWidth-1:0] next_rank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q      <= '0;
      place_count_q <= '0;
      take_count_q  <= '0;
      next_rank_q   <= '0;
    end else begin
      if (place_valid_q) begin
        placed_q[place_index_q]      <= 1'b1;
        entry_order_q[place_index_q] <= place_count_q;
        place_count_q                <= place_count_q + 32'd1;
      end
      if (row_take) begin
        for (int entry = 0; entry < EntriesPerBeat; entry++) begin
          placed_q[{take_row_q[RowWidth-1:0], ColumnWidth'(entry)}] <= 1'b0;
        end
        take_count_q <= take_count_q + 32'($countones(row_mask));
      end
      if (take_result) next_rank_q <= next_rank_q + KWidth'(1);
      if (done_valid && done_ready) next_rank_q <= '0;
    end
  end

  ion_pq_out_rank_order :
  assert property (take_result |-> KWidth'(result.rank) == next_rank_q)
  else $error("ion_pq_out: result of rank %0d where %0d is due", result.rank, next_rank_q);

  ion_pq_out_done_count :
  assert property (done_valid && done_ready |-> done.count == next_rank_q)
  else $error("ion_pq_out: done with count %0d after %0d results", done.count, next_rank_q);

  ion_pq_out_start_room :
  assert property (start_push |-> start_room)
  else $error("ion_pq_out: more jobs in the result buffer than slots");

  ion_pq_out_request_room :
  assert property (req_push |-> req_count < ReqCountWidth'(ReqDepth))
  else $error("ion_pq_out: identifier read with no room");

  ion_pq_out_id_return :
  assert property (id_r_valid |-> (track_valid & track_pop) != '0)
  else $error("ion_pq_out: identifier beat with no read in flight");

  // An entry is placed once, into a free entry of an open row
  ion_pq_out_placed_once :
  assert property (place_valid_q |-> !placed_q[place_index_q] && !ready_q[place_index_q])
  else $error("ion_pq_out: window entry %0d placed twice", place_index_q);

  // An identifier lands once, on a placed entry that waits for it
  ion_pq_out_resolved_once :
  assert property (answer_valid_q |-> placed_q[answer_index_q] && !ready_q[answer_index_q])
  else
    $error(
        "ion_pq_out: identifier for window entry %0d that does not wait for one", answer_index_q
    );

  ion_pq_out_one_landing :
  assert property (place_valid_q && answer_valid_q |-> place_index_q != answer_index_q)
  else $error("ion_pq_out: entry %0d placed and resolved in one cycle", place_index_q);

  // A row leaves once, with every entry of its beat resolved and no other entry placed
  ion_pq_out_row_whole :
  assert property (row_take |-> (row_ready & row_mask) == row_mask && row_mask[0] &&
                   (placed_q[{take_row_q[RowWidth-1:0], ColumnWidth'(0)}+:EntriesPerBeat] ==
                    row_mask))
  else
    $error(
        "ion_pq_out: row %0d taken with entries %b resolved, %b in the beat",
        take_row_q[RowWidth-1:0],
        row_ready,
        row_mask
    );

  // Entries leave in the order in which they were placed, which is rank order
  for (genvar entry = 0; entry < EntriesPerBeat; entry++) begin : gen_order_check
    ion_pq_out_take_order :
    assert property (row_take && row_mask[entry] |->
        entry_order_q[{take_row_q[RowWidth-1:0], ColumnWidth'(entry)}] == take_count_q + entry)
    else
      $error(
          "ion_pq_out: entry %0d of row %0d written out of order", entry, take_row_q[RowWidth-1:0]
      );
  end

  ion_pq_out_rows_bounded :
  assert property (rows_used <= row_pointer_t'(WindowRows))
  else $error("ion_pq_out: %0d window rows in use", rows_used);

  ion_pq_out_id_ar_stable :
  assert property (id_ar_valid && !id_ar_ready |=> id_ar_valid && $stable(id_ar))
  else $error("ion_pq_out: identifier read changed while stalled");
`endif

endmodule
