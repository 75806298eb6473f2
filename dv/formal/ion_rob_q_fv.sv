// Reorder buffer proof, build Q

module ion_rob_q_fv
  import ion_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               req_valid_i,
    input ion_row_req_t       req_i,
    input logic               row_ar_ready_i,
    input logic               r_offer,
    input logic               r_pick,
    input logic         [1:0] r_resp,
    input logic               rel_ready_i,
    input logic               choose
);

  // Reduced build Q sizes
  localparam ion_cfg_t BuildCfg = IonCfgQ;

  `include "ion_rob_fv_sizes.svh"

  // Q8 rows of 4 to 7 groups (D of 64 to 112), read as 3 or 4 beats
  localparam int unsigned GroupsMin = 4;
  localparam int unsigned GroupsMax = 7;

  // A complete head request waits less than this while the consumer is ready
  localparam int unsigned ReleaseBound = 4;

  typedef logic [BeatCountWidth-1:0] count_t;

  typedef struct packed {
    address_t address;
    beat_t    last;
    logic     tracked;
    logic     second;
  } read_t;

  `include "ion_rob_fv_env.svh"

  // Row shape of a request
  logic   req_q8;
  beat_t  req_row_last;
  count_t req_row_beats;

  assign req_q8        = (req_i.tok.kind == TokRow) && req_i.tok.q8;
  assign req_row_last  = beat_t'(req_i.tok.row_beats >> 1);
  assign req_row_beats = count_t'(req_row_last) + count_t'(1);

  // Open split row: the second part is the next request
  logic     pair_open_q;
  ion_tok_t pair_tok_q;
  count_t   pair_rest_q;
  logic     take_second;

  assign take_second = take && pair_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
      pair_tok_q  <= '0;
      pair_rest_q <= '0;
    end else if (take && req_q8) begin
      pair_open_q          <= !pair_open_q && (req_i.beats != req_row_beats);
      pair_tok_q           <= req_i.tok;
      pair_tok_q.beat_base <= beat_t'(req_i.beats);
      pair_rest_q          <= req_row_beats - req_i.beats;
    end
  end

  // Requests are legal rows
  always @(posedge clk) begin
    if (rst_n) begin
      if (req_i.tok.kind != TokRow) begin
        assume (!req_i.tok.q8);
      end
      if (req_i.tok.kind == TokRow && !req_i.tok.q8) begin
        assume (req_i.beats != '0 && req_i.beats <= count_t'(MaxRowBeats));
      end
      if (req_q8 && !pair_open_q) begin
        assume (req_i.tok.row_beats >= 5'(GroupsMin) && req_i.tok.row_beats <= 5'(GroupsMax));
        assume (req_i.tok.beat_base == '0);
        assume (req_i.beats != '0 && req_i.beats <= req_row_beats);
      end
      if (pair_open_q) begin
        assume (req_i.tok == pair_tok_q && req_i.beats == pair_rest_q);
      end
    end
  end

  // Tracked request: a token, a bf16 read or a whole Q8 row, chosen at its first part
  logic                       trk_q;
  units_t                     trk_ahead_q;
  ion_tok_t                   trk_tok_q;
  logic                       trk_read_q;
  logic                       trk_q8_q;
  logic                       trk_open_q;
  beat_t                      trk_last_unit_q;
  beat_t                      trk_split_q;
  address_t [            1:0] trk_address_q;
  beat_t                      trk_sent_q;
  count_t                     trk_returned_q;
  logic     [            1:0] trk_err_q;
  logic     [            1:0] trk_ar_left_q;
  logic     [            2:0] trk_ar_ahead_q;
  logic                       trk_ar_part_q;
  logic     [MaxRowBeats-1:0] trk_released_q;
  logic                       start;
  logic                       trk_head;
  logic                       trk_unit;
  logic                       trk_end;
  logic                       trk_ar;
  logic                       trk_beat;
  logic                       trk_more;
  logic                       trk_complete;

  assign start = take && choose && !trk_q && !pair_open_q;
  assign trk_more = take_second && trk_q && trk_open_q;
  assign trk_head = trk_q && (trk_ahead_q == '0);
  assign trk_unit = rel_fire && trk_head;
  assign trk_end = trk_unit && (trk_sent_q == trk_last_unit_q);
  assign trk_ar = ar_fire && (trk_ar_left_q != '0) && (trk_ar_ahead_q == '0);
  assign trk_beat = row_r_valid_i && r_read.tracked;
  assign trk_complete = !trk_read_q || (!trk_open_q
                        && trk_returned_q == count_t'(trk_last_unit_q) + count_t'(1));

  always_comb begin
    ar_read         = '0;
    ar_read.address = row_ar_o.addr[3:0];
    ar_read.last    = beat_t'(row_ar_o.len);
    ar_read.tracked = trk_ar;
    ar_read.second  = trk_ar_part_q;
  end

  // Expected unit of the tracked request: a Q8 row leads with its last beat
  beat_t trk_beat_index;
  logic trk_part;
  beat_t trk_read_beat;
  beat_t trk_index;
  logic [2*MaxRowBeats-1:0] trk_all;

  assign trk_beat_index = !trk_q8_q ? trk_sent_q
                        : (trk_sent_q == '0) ? trk_last_unit_q : trk_sent_q - beat_t'(1);
  assign trk_part = trk_q8_q && (trk_beat_index >= trk_split_q);
  assign trk_read_beat = trk_part ? trk_beat_index - trk_split_q : trk_beat_index;
  assign trk_index = trk_q8_q ? rel_o.beat : rel_o.beat - trk_tok_q.beat_base;
  assign trk_all = (2 * MaxRowBeats)'((1 << (32'(trk_last_unit_q) + 1)) - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_q           <= 1'b0;
      trk_ahead_q     <= '0;
      trk_tok_q       <= '0;
      trk_read_q      <= 1'b0;
      trk_q8_q        <= 1'b0;
      trk_open_q      <= 1'b0;
      trk_last_unit_q <= '0;
      trk_split_q     <= '0;
      trk_address_q   <= '0;
      trk_sent_q      <= '0;
      trk_returned_q  <= '0;
      trk_err_q       <= '0;
      trk_ar_left_q   <= '0;
      trk_ar_ahead_q  <= '0;
      trk_ar_part_q   <= 1'b0;
      trk_released_q  <= '0;
    end else begin
      if (start) begin
        trk_q <= 1'b1;
        trk_ahead_q <= units_q - units_t'(rel_fire);
        trk_tok_q <= req_i.tok;
        trk_read_q <= take_read;
        trk_q8_q <= req_q8;
        trk_open_q <= req_q8 && (req_i.beats != req_row_beats);
        trk_last_unit_q  <= !take_read ? '0 : req_q8 ? req_row_last
                                                      : beat_t'(req_i.beats - count_t'(1));
        trk_split_q <= beat_t'(req_i.beats);
        trk_address_q[0] <= req_i.addr[3:0];
        trk_sent_q <= '0;
        trk_returned_q <= '0;
        trk_err_q <= '0;
        trk_ar_left_q <= 2'(take_read);
        trk_ar_ahead_q <= reads_q - 3'(ar_fire);
        trk_ar_part_q <= 1'b0;
        trk_released_q <= '0;
      end else begin
        if (trk_end) begin
          trk_q <= 1'b0;
        end else if (trk_unit) begin
          trk_sent_q <= trk_sent_q + beat_t'(1);
        end else if (trk_q && rel_fire) begin
          trk_ahead_q <= trk_ahead_q - units_t'(1);
        end
        if (trk_unit) begin
          trk_released_q[trk_index] <= 1'b1;
        end

        if (trk_more) begin
          trk_open_q       <= 1'b0;
          trk_address_q[1] <= req_i.addr[3:0];
        end
        trk_ar_left_q <= trk_ar_left_q - 2'(trk_ar) + 2'(trk_more);
        if (trk_ar) begin
          trk_ar_part_q <= 1'b1;
        end
        if (ar_fire && trk_ar_ahead_q != '0) begin
          trk_ar_ahead_q <= trk_ar_ahead_q - 3'd1;
        end

        if (trk_beat) begin
          trk_returned_q <= trk_returned_q + count_t'(1);
          if (r_resp[1]) begin
            trk_err_q[r_read.second] <= 1'b1;
          end
        end
      end
    end
  end

  // Shadow state of the RTL's Q8 checks
  slot_t                row_slot_q      [Tags];
  logic     [Beats-1:0] slot_written_q;
  logic     [ Tags-1:0] tag_live_q;
  logic                 row_open_q;
  beat_t                row_next_q;
  beat_t                row_open_last_q;
  ion_tok_t             row_tok_q;
  beat_t                head_row_last;
  slot_t                head_row_slot;
  beat_t                rel_row_last;
  logic                 rel_q8;

  assign head_row_last = beat_t'(u_dut.head.tok.row_beats >> 1);
  assign head_row_slot = row_slot_q[u_dut.head.tag];
  assign rel_row_last  = beat_t'(rel_o.tok.row_beats >> 1);
  assign rel_q8        = (rel_o.tok.kind == TokRow) && rel_o.tok.q8;

  // The RTL's checker block is left out of synthesis and uses SVA that the proof front end
  // refuses, so its arrival function and shadow state are restated here.
  function automatic logic row_arrived(input logic [Beats-1:0] written, input slot_t first,
                                       input beat_t last);
    for (int unsigned beat = 0; beat < MaxRowBeats; beat++) begin
      if (beat_t'(beat) <= last && !written[first+slot_t'(beat)]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (u_dut.issue) begin
      row_slot_q[u_dut.next_tag_q] <= u_dut.write_slot_q - slot_t'(req_i.tok.beat_base);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_written_q  <= '0;
      tag_live_q      <= '0;
      row_open_q      <= 1'b0;
      row_next_q      <= '0;
      row_open_last_q <= '0;
      row_tok_q       <= '0;
    end else begin
      if (u_dut.write_valid_q) begin
        slot_written_q[u_dut.write_addr_q] <= 1'b1;
      end
      if (u_dut.release_read) begin
        slot_written_q[u_dut.release_addr] <= 1'b0;
      end
      if (u_dut.issue) begin
        tag_live_q[u_dut.next_tag_q] <= 1'b1;
      end
      if (u_dut.tag_freed) begin
        tag_live_q[u_dut.out_tag_q] <= 1'b0;
      end
      if (u_dut.tag_freed && u_dut.out_joined) begin
        tag_live_q[u_dut.out_tag_q+tag_t'(1)] <= 1'b0;
      end
      if (rel_fire && rel_q8) begin
        if (!row_open_q) begin
          row_open_q      <= 1'b1;
          row_next_q      <= '0;
          row_open_last_q <= rel_row_last;
          row_tok_q       <= rel_o.tok;
        end else if (row_next_q + beat_t'(1) == row_open_last_q) begin
          row_open_q <= 1'b0;
        end else begin
          row_next_q <= row_next_q + beat_t'(1);
        end
      end
    end
  end

`ifdef ION_FV_STREAM
  // Queue words still to release, oldest first: the read-ahead, the word being read, the queue
  localparam int unsigned QueueDepth = Cfg.release_depth;
  localparam int unsigned AheadDepth = 3;
  localparam int unsigned PipeDepth = AheadDepth + 1 + QueueDepth;

  typedef struct packed {
    ion_tok_t tok;
    tag_t     tag;
    beat_t    last_beat;
  } entry_t;

  typedef struct packed {
    logic  lead;
    logic  joined;
    logic  skip;
    beat_t stop_beat;
    slot_t lead_slot;
  } q8_entry_t;

  typedef struct packed {
    q8_entry_t q8;
    entry_t    entry;
  } word_t;

  word_t       pipe       [PipeDepth];
  logic  [3:0] pipe_count;
  word_t       pipe_last;
  logic  [2:0] queued;
  logic  [1:0] ahead;
  logic        reading;

  assign queued  = 3'(QueueDepth) - 3'(u_dut.free_entries_q);
  assign ahead   = 2'(u_dut.prefetch_count);
  assign reading = u_dut.queue_data_valid_q;

  always_comb begin
    for (int index = 0; index < PipeDepth; index++) begin
      pipe[index] = '0;
      if (index < 32'(ahead)) begin
        pipe[index] = word_t'(u_dut.ahead_q[index]);
      end else if (reading && index == 32'(ahead)) begin
        pipe[index] = word_t'(u_dut.u_queue.rd_data);
      end else if (index < 32'(ahead) + 32'(reading) + 32'(queued)) begin
        pipe[index] = word_t'(u_dut.u_queue.gen_flops.storage[u_dut.queue_read_q+2'(
            index - 32'(ahead) - 32'(reading)
        )]);
      end
    end
    pipe_count = 4'(ahead) + 4'(reading) + 4'(queued);
    pipe_last  = '0;
    for (int index = 0; index < PipeDepth; index++) begin
      if (4'(index) + 4'd1 == pipe_count) begin
        pipe_last = pipe[index];
      end
    end
  end

  // Row shape of a queue word
  function automatic logic word_q8(input word_t word);
    return word.entry.tok.kind == TokRow && word.entry.tok.q8;
  endfunction

  function automatic beat_t word_row_last(input word_t word);
    return beat_t'(word.entry.tok.row_beats >> 1);
  endfunction

  // A first part that the next part of its row must follow
  function automatic logic word_open(input word_t word);
    return word_q8(word) && word.q8.lead && word.q8.stop_beat + beat_t'(1) != word_row_last(word);
  endfunction

  // Shapes of a word: an unsplit row, the first part of a split row (joined when its second part
  // holds only the last beat), a second part, or a bf16 read or token
  function automatic logic word_legal(input word_t word);
    beat_t last;
    beat_t base;
    beat_t stop;
    beat_t part_last;
    last      = word_row_last(word);
    base      = word.entry.tok.beat_base;
    stop      = word.q8.stop_beat;
    part_last = word.entry.last_beat;
    if (!word_q8(word)) begin
      return !word.q8.lead && !word.q8.joined && !word.q8.skip && stop == part_last;
    end
    if (word.entry.tok.row_beats < 5'(GroupsMin) || word.entry.tok.row_beats > 5'(GroupsMax)) begin
      return 1'b0;
    end
    if (!word.q8.lead) begin
      return base != '0 && base < last && !word.q8.joined && word.q8.skip
          && base + part_last == last && stop + beat_t'(1) == part_last;
    end
    if (base != '0 || stop >= last) begin
      return 1'b0;
    end
    if (word.q8.joined) begin
      return stop + beat_t'(1) == last && part_last == stop && word.q8.skip;
    end
    if (stop + beat_t'(1) == last) begin
      return part_last == last && word.q8.skip;
    end
    return part_last == stop && !word.q8.skip;
  endfunction

  // Token fields of one row, apart from the first beat of the part
  function automatic logic same_row(input ion_tok_t left, input ion_tok_t right);
    ion_tok_t a;
    ion_tok_t b;
    a           = left;
    b           = right;
    a.beat_base = '0;
    b.beat_base = '0;
    return a == b;
  endfunction

  function automatic logic word_follows(input word_t first, input word_t next);
    if (!word_open(first) && !(word_q8(next) && !next.q8.lead)) begin
      return 1'b1;
    end
    return word_open(
        first
    ) && word_q8(
        next
    ) && !next.q8.lead && next.entry.tok.beat_base == first.q8.stop_beat + beat_t'(1) && same_row(
        first.entry.tok, next.entry.tok
    );
  endfunction

  // Open row once the output register has left
  logic     post_open;
  beat_t    post_next;
  beat_t    post_last;
  ion_tok_t post_tok;

  always_comb begin
    post_open = row_open_q;
    post_next = row_next_q;
    post_last = row_open_last_q;
    post_tok  = row_tok_q;
    if (rel_valid_o && rel_q8) begin
      if (!row_open_q) begin
        post_open = 1'b1;
        post_next = '0;
        post_last = rel_row_last;
        post_tok  = rel_o.tok;
      end else if (row_next_q + beat_t'(1) == row_open_last_q) begin
        post_open = 1'b0;
      end else begin
        post_next = row_next_q + beat_t'(1);
      end
    end
  end

  // Second part still to be requested, with a queue entry of its own
  logic pair_entry;

  assign pair_entry = pair_open_q && pair_rest_q != count_t'(1);

  // Invariants that carry the induction step
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!first_q);

      // Queue and read-ahead pointers
      assert (u_dut.free_entries_q <= 3'(QueueDepth));
      assert (u_dut.queue_read_q == u_dut.queue_write_q - 2'(queued));
      assert (u_dut.prefetch_count <= 2'(AheadDepth));
      if (u_dut.head_valid) begin
        assert (u_dut.head_done_q == u_dut.head_done);
      end
      assert (32'(u_dut.prefetch_count) + 32'(reading) <= AheadDepth);

      // Words are legal and the parts of a split row follow each other
      for (int index = 0; index < PipeDepth; index++) begin
        if (4'(index) < pipe_count) begin
          assert (word_legal(pipe[index]));
        end
        if (4'(index) + 4'd1 < pipe_count) begin
          assert (word_follows(pipe[index], pipe[index+1]));
        end
      end

      // The open request pair matches the newest word, or the open row once the pipe is empty
      if (pair_open_q) begin
        assert (pair_tok_q.kind == TokRow && pair_tok_q.q8);
        assert (pair_tok_q.row_beats >= 5'(GroupsMin) && pair_tok_q.row_beats <= 5'(GroupsMax));
        assert (pair_tok_q.beat_base != '0);
        assert (count_t'(pair_tok_q.beat_base) + pair_rest_q
                == count_t'(pair_tok_q.row_beats >> 1) + count_t'(1));
      end
      if (pipe_count != '0) begin
        if (pair_entry) begin
          assert (word_open(pipe_last) && pipe_last.q8.stop_beat + beat_t'(1) ==
                  pair_tok_q.beat_base && same_row(pipe_last.entry.tok, pair_tok_q));
        end else begin
          assert (!word_open(pipe_last));
        end
      end else if (pair_entry) begin
        assert (post_open && post_next == pair_tok_q.beat_base
                && post_last == beat_t'(pair_tok_q.row_beats >> 1)
                && same_row(post_tok, pair_tok_q));
      end else begin
        assert (!post_open);
      end

      // The head continues the open row, or starts a new one
      if (ahead == '0) begin
        assert (!u_dut.gen_q8.lead_done_q && u_dut.release_beat_q == '0);
      end
      if (pipe_count != '0) begin
        if (word_q8(pipe[0]) && pipe[0].q8.lead && !u_dut.gen_q8.lead_done_q) begin
          assert (!post_open && u_dut.release_beat_q == '0);
        end else if (word_q8(pipe[0])) begin
          assert (post_open && post_last == word_row_last(pipe[0]) && post_next ==
                  pipe[0].entry.tok.beat_base + u_dut.release_beat_q && u_dut.release_beat_q <=
                  pipe[0].q8.stop_beat && same_row(post_tok, pipe[0].entry.tok));
        end else begin
          assert (!post_open && !u_dut.gen_q8.lead_done_q);
          if (pipe[0].entry.tok.kind != TokRow) begin
            assert (u_dut.release_beat_q == '0);
          end
        end
      end

      // The released row has a legal shape
      if (rel_valid_o && rel_q8) begin
        assert (rel_o.tok.row_beats >= 5'(GroupsMin) && rel_o.tok.row_beats <= 5'(GroupsMax));
      end
      if (row_open_q) begin
        assert (row_next_q < row_open_last_q);
        assert (row_tok_q.kind == TokRow && row_tok_q.q8);
        assert (row_open_last_q == beat_t'(row_tok_q.row_beats >> 1));
        assert (row_tok_q.row_beats >= 5'(GroupsMin) && row_tok_q.row_beats <= 5'(GroupsMax));
      end

      // Properties: every Q8 row leaves as its last beat, then the rest in order, each once
      ion_rob_q8_last_first :
      assert (!(rel_valid_o && rel_q8 && !row_open_q) || rel_o.beat == rel_row_last);
      ion_rob_q8_beat_order :
      assert (!(rel_valid_o && row_open_q)
              || (rel_q8 && rel_row_last == row_open_last_q && rel_o.beat == row_next_q));
      ion_rob_q_row_tok : assert (!(rel_valid_o && row_open_q) || same_row(rel_o.tok, row_tok_q));
    end
  end

`ifdef ION_FV_SLOTS
  // Tags held from the oldest to the newest, each holding the buffer slots after the one before
  typedef logic [4:0] tag_count_t;
  typedef logic [7:0] slot_count_t;

  tag_count_t  tags_held;
  slot_count_t slots_held;
  tag_t        oldest_tag;
  slot_t       oldest_slot;
  logic        out_holds;
  tag_count_t  out_tags;
  tag_t        head_tag;
  slot_count_t slots_sum;
  tag_count_t  reads_before[PipeDepth+1];
  logic        read_tail   [  PipeDepth];
  logic        pipe_reads;

  assign tags_held   = tag_count_t'(Tags) - tag_count_t'(u_dut.free_tags_q);
  assign slots_held  = slot_count_t'(Beats) - slot_count_t'(u_dut.free_beats_q);
  assign oldest_tag  = u_dut.next_tag_q - tag_t'(tags_held);
  assign oldest_slot = u_dut.write_slot_q - slot_t'(slots_held);
  assign out_holds   = u_dut.out_valid_q && u_dut.out_frees_q;
  assign out_tags    = out_holds ? tag_count_t'(1) + tag_count_t'(u_dut.out_joined) : '0;
  assign head_tag    = oldest_tag + tag_t'(out_tags);

  // Tags issued after the oldest one held
  function automatic tag_count_t tag_age(input tag_t tag);
    tag_t age;
    age = tag - oldest_tag;
    return tag_count_t'(age);
  endfunction

  function automatic logic tag_held(input tag_t tag);
    return tag_age(tag) < tags_held;
  endfunction

  // Count the tags of the queued reads ahead of each word
  always_comb begin
    slots_sum       = '0;
    reads_before[0] = out_tags;
    pipe_reads      = 1'b0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (tag_held(tag_t'(tag))) begin
        slots_sum = slots_sum + slot_count_t'(u_dut.tag_last_beat_q[tag]) + slot_count_t'(1);
      end
    end
    for (int index = 0; index < PipeDepth; index++) begin
      read_tail[index] = pipe[index].q8.joined && !(4'(index) + 4'd1 == pipe_count && pair_open_q);
      reads_before[index+1] = reads_before[index];
      if (4'(index) < pipe_count && pipe[index].entry.tok.kind == TokRow) begin
        pipe_reads = 1'b1;
        reads_before[index+1] = reads_before[index] + tag_count_t'(1) + tag_count_t'(read_tail[index]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (32'(u_dut.free_tags_q) <= Tags && 32'(u_dut.free_beats_q) <= Beats);
      assert (slots_sum == slots_held);
      if (tags_held != '0) begin
        assert (u_dut.tag_base_q[oldest_tag] == oldest_slot);
      end
      for (int tag = 0; tag < Tags; tag++) begin
        assert (tag_live_q[tag] == tag_held(tag_t'(tag)));
        if (tag_age(tag_t'(tag)) + tag_count_t'(1) < tags_held) begin
          assert (u_dut.tag_base_q[tag_t'(tag)+tag_t'(1)] == u_dut.tag_base_q[tag]
                  + slot_t'(u_dut.tag_last_beat_q[tag]) + slot_t'(1));
        end
      end

      // The output register holds the oldest tags, and the queued reads the rest in order
      if (out_holds) begin
        assert (u_dut.out_tag_q == oldest_tag);
        assert (u_dut.out_size_q == 5'(u_dut.tag_last_beat_q[oldest_tag]) + 5'd1
                + 5'(u_dut.out_joined));
        if (u_dut.out_joined) begin
          assert (u_dut.tag_last_beat_q[oldest_tag+tag_t'(1)] == '0);
          assert (!(pair_open_q && pipe_count == '0));
        end
      end
      assert (reads_before[PipeDepth] == tags_held);
      for (int index = 0; index < PipeDepth; index++) begin
        if (4'(index) < pipe_count && pipe[index].entry.tok.kind == TokRow) begin
          assert (pipe[index].entry.tag == oldest_tag + tag_t'(reads_before[index]));
          assert (u_dut.tag_last_beat_q[pipe[index].entry.tag] == pipe[index].entry.last_beat);
          assert (row_slot_q[pipe[index].entry.tag] == u_dut.tag_base_q[pipe[index].entry.tag]
                  - slot_t'(pipe[index].entry.tok.beat_base));
          assert (u_dut.gen_q8.tag_split_q[pipe[index].entry.tag] == (word_q8(
              pipe[index]
          ) && pipe[index].q8.lead && (pipe[index].q8.joined || word_open(
              pipe[index]
          ))));
          if (pipe[index].q8.lead) begin
            assert (pipe[index].q8.lead_slot == u_dut.tag_base_q[pipe[index].entry.tag]
                    + slot_t'(word_row_last(pipe[index])));
          end
          if (read_tail[index]) begin
            assert (u_dut.tag_last_beat_q[pipe[index].entry.tag+tag_t'(1)] == '0);
          end
        end
      end

      // Release reads from the first queued read
      if (pipe_reads) begin
        assert (u_dut.release_slot_q == u_dut.tag_base_q[head_tag]
                + ((pipe[0].entry.tok.kind == TokRow) ? slot_t'(u_dut.release_beat_q) : '0));
      end else begin
        assert (u_dut.release_slot_q == u_dut.write_slot_q);
      end

      // A joined first part waits for its tail to be issued
      if (pair_open_q && pair_rest_q == count_t'(1)) begin
        assert (pipe_count != '0 && word_q8(
            pipe_last
        ) && pipe_last.q8.lead && pipe_last.q8.joined && same_row(
            pipe_last.entry.tok, pair_tok_q
        ) && pipe_last.q8.stop_beat + beat_t'(1) == pair_tok_q.beat_base);
        assert (u_dut.gen_q8.tag_split_q[pipe_last.entry.tag]
                && !u_dut.gen_q8.row_done_q[pipe_last.entry.tag]);
        if (pipe_count == 4'd1) begin
          assert (!u_dut.gen_q8.lead_done_q);
        end
      end

      // Properties: each beat is read from its own slot, and tags and beats are freed whole
      ion_rob_q8_lead_slot :
      assert (!(u_dut.release_read && u_dut.gen_q8.lead_pending)
              || u_dut.release_addr == head_row_slot + slot_t'(head_row_last));
      ion_rob_q_release_slot :
      assert (!(u_dut.release_read && !u_dut.gen_q8.lead_pending)
              || u_dut.release_addr == u_dut.tag_base_q[u_dut.head.tag] + slot_t'(u_dut.release_beat_q));
      ion_rob_q8_beats_idle : assert (u_dut.free_tags_q != Tags || u_dut.free_beats_q == Beats);
      ion_rob_q8_joined_live :
      assert (!(u_dut.tag_freed && u_dut.out_joined) || tag_live_q[u_dut.out_tag_q+tag_t'(1)]);
    end
  end
`endif
`endif

  // Wait of the tracked request at the head while the consumer is ready
  logic [4:0] head_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (trk_head && trk_complete && rel_ready_i && !trk_unit) begin
      head_wait_q <= head_wait_q + 5'd1;
    end else begin
      head_wait_q <= '0;
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ION_FV_ORDER
      // Nothing leaves that was not requested
      ion_rob_q_requested : assert (!rel_fire || units_q != '0);

      // The tracked request leaves whole, in order, each beat once, with its own data and error
      if (trk_unit) begin
        ion_rob_q_fields :
        assert (rel_o.tok.kind == trk_tok_q.kind && rel_o.tok.job == trk_tok_q.job
                && rel_o.tok.bag == trk_tok_q.bag && rel_o.tok.q8 == trk_tok_q.q8
                && rel_o.tok.row_beats == trk_tok_q.row_beats);
        if (trk_read_q) begin
          ion_rob_q_complete : assert (trk_complete);
          ion_rob_q_beat_order :
          assert (rel_o.beat == (trk_q8_q ? trk_beat_index : trk_tok_q.beat_base + trk_beat_index));
          ion_rob_q_beat_once : assert (!trk_released_q[trk_index]);
          if (trk_end) begin
            ion_rob_q_all_beats :
            assert ((2 * MaxRowBeats)'(trk_released_q) + ((2 * MaxRowBeats)'(1) << trk_index)
                    == trk_all);
          end
        end
      end

      // The RTL's arrival check: the first release reads the last slot once the whole row is written
      ion_rob_q8_row_arrived :
      assert (!(u_dut.release_read && u_dut.gen_q8.lead_pending) || row_arrived(
          slot_written_q, head_row_slot, head_row_last
      ));
`endif

`ifdef ION_FV_DATA
      // The tracked request's beats carry their own data and their own read's error
      if (trk_unit) begin
        if (trk_read_q) begin
          ion_rob_q_beat_data :
          assert (rel_o.data[7:0] == {trk_address_q[trk_part], trk_read_beat});
          ion_rob_q_beat_err : assert (rel_o.err == trk_err_q[trk_part]);
        end else begin
          ion_rob_q_token_err : assert (!rel_o.err);
        end
      end
`endif

`ifdef ION_FV_COVER
      // Reach whole Q8 rows of each shape within the depth of the bounded tasks
      cover (trk_end && trk_q8_q && trk_split_q == trk_last_unit_q + beat_t'(1));
      cover (trk_end && trk_q8_q && trk_split_q < trk_last_unit_q && trk_err_q == 2'b10);
      cover (trk_end && trk_q8_q && trk_split_q == trk_last_unit_q && trk_err_q == 2'b01);
      cover (trk_end && trk_q8_q && trk_last_unit_q == beat_t'(3));
      cover (u_dut.release_read && u_dut.gen_q8.lead_pending && u_dut.free_beats_q == '0);
      cover (head_wait_q == 5'(ReleaseBound - 1));
`endif

`ifdef ION_FV_PROGRESS
      // A complete head request leaves a unit within the bound
      ion_rob_q_progress : assert (head_wait_q < 5'(ReleaseBound));
`endif
    end
  end

endmodule
