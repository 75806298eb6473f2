// Read tracker and reorder buffer proof

module ion_rob_fv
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

  // Reduced build S sizes
  localparam ion_cfg_t BuildCfg = IonCfgS;

  `include "ion_rob_fv_sizes.svh"

  localparam int unsigned ReleaseBound = 6;

  typedef struct packed {
    address_t address;
    beat_t    last;
    tag_t     tag;
    slot_t    base;
    logic     tracked;
  } read_t;

  `include "ion_rob_fv_env.svh"

  // Reads are one to MaxRowBeats beats
  always @(posedge clk) begin
    if (rst_n) begin
      if (req_i.tok.kind == TokRow) begin
        assume (req_i.beats != '0 && req_i.beats <= BeatCountWidth'(MaxRowBeats));
      end
    end
  end

  // Tag and first slot of the next read to leave
  tag_t  ar_tag_q;
  slot_t ar_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_tag_q  <= '0;
      ar_slot_q <= '0;
    end else if (ar_fire) begin
      ar_tag_q  <= ar_tag_q + tag_t'(1);
      ar_slot_q <= ar_slot_q + slot_t'(row_ar_o.len) + slot_t'(1);
    end
  end

  // Tracked request
  logic           trk_q;
  units_t         trk_ahead_q;
  ion_tok_t       trk_tok_q;
  address_t       trk_address_q;
  logic           trk_read_q;
  beat_t          trk_last_q;
  beat_t          trk_sent_q;
  logic     [4:0] trk_returned_q;
  logic           trk_err_q;
  logic           trk_ar_q;
  logic     [2:0] trk_ar_ahead_q;
  logic           start;
  logic           trk_head;
  logic           trk_unit;
  logic           trk_end;
  logic           trk_ar;
  logic           trk_beat;

  assign start    = take && choose && !trk_q;
  assign trk_head = trk_q && (trk_ahead_q == '0);
  assign trk_unit = rel_fire && trk_head;
  assign trk_end  = trk_unit && (!trk_read_q || trk_sent_q == trk_last_q);
  assign trk_ar   = ar_fire && trk_ar_q && (trk_ar_ahead_q == '0);
  assign trk_beat = row_r_valid_i && r_read.tracked;

  always_comb begin
    ar_read         = '0;
    ar_read.address = row_ar_o.addr[3:0];
    ar_read.last    = beat_t'(row_ar_o.len);
    ar_read.tag     = ar_tag_q;
    ar_read.base    = ar_slot_q;
    ar_read.tracked = trk_ar;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_q          <= 1'b0;
      trk_ahead_q    <= '0;
      trk_tok_q      <= '0;
      trk_read_q     <= 1'b0;
      trk_last_q     <= '0;
      trk_address_q  <= '0;
      trk_sent_q     <= '0;
      trk_returned_q <= '0;
      trk_err_q      <= 1'b0;
      trk_ar_q       <= 1'b0;
      trk_ar_ahead_q <= '0;
    end else begin
      if (start) begin
        trk_q          <= 1'b1;
        trk_ahead_q    <= units_q - units_t'(rel_fire);
        trk_tok_q      <= req_i.tok;
        trk_read_q     <= take_read;
        trk_last_q     <= beat_t'(req_i.beats - BeatCountWidth'(1));
        trk_address_q  <= req_i.addr[3:0];
        trk_sent_q     <= '0;
        trk_returned_q <= '0;
        trk_err_q      <= 1'b0;
        trk_ar_q       <= take_read;
        trk_ar_ahead_q <= reads_q - 3'(ar_fire);
      end else begin
        if (trk_end) begin
          trk_q <= 1'b0;
        end else if (trk_unit) begin
          trk_sent_q <= trk_sent_q + beat_t'(1);
        end else if (trk_q && rel_fire) begin
          trk_ahead_q <= trk_ahead_q - units_t'(1);
        end

        if (trk_ar) begin
          trk_ar_q <= 1'b0;
        end else if (ar_fire && trk_ar_q) begin
          trk_ar_ahead_q <= trk_ar_ahead_q - 3'd1;
        end

        if (trk_beat) begin
          trk_returned_q <= trk_returned_q + 5'd1;
          if (r_resp[1]) begin
            trk_err_q <= 1'b1;
          end
        end
      end
    end
  end

  // Tags and beats held by the tracker
  logic [Tags-1:0] tag_live_q;
  logic [     6:0] beats_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q   <= '0;
      beats_live_q <= '0;
    end else begin
      if (u_dut.issue) begin
        tag_live_q[u_dut.next_tag_q] <= 1'b1;
      end
      if (u_dut.tag_freed) begin
        tag_live_q[u_dut.out_tag_q] <= 1'b0;
      end
      beats_live_q <= beats_live_q + (u_dut.issue ? 7'(req_i.beats) : 7'd0)
          - (u_dut.tag_freed ? 7'(u_dut.beats_freed) : 7'd0);
    end
  end

  // Wait of the tracked entry at the head while the consumer is ready
  logic [5:0] head_wait_q;
  logic       head_ready;

  assign head_ready = trk_head && (!trk_read_q || trk_returned_q == 5'(trk_last_q) + 5'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (head_ready && rel_ready_i && !trk_unit) begin
      head_wait_q <= head_wait_q + 6'd1;
    end else begin
      head_wait_q <= '0;
    end
  end

`ifdef ION_FV_QUEUE_MAP
  // Every request taken, numbered in issue order
  localparam int unsigned QueueDepth = Cfg.release_depth;
  localparam int unsigned TokWidth = $bits(ion_tok_t);
  localparam int unsigned EntryWidth = TokWidth + $clog2(Tags) + RowBeatWidth;

  typedef logic [3:0] seq_t;

  typedef struct packed {
    ion_tok_kind_e       kind;
    logic [JobWidth-1:0] job;
    logic [7:0]          bag;
    beat_t               beat_base;
    beat_t               last;
    tag_t                tag;
    address_t            address;
    slot_t               base;
  } issued_t;

  issued_t issued_q   [16];
  seq_t    write_seq_q;
  seq_t    release_seq_q;
  beat_t   consumed_beat_q;
  issued_t oldest;
  logic    oldest_read;
  logic    unit_last;

  assign oldest      = issued_q[release_seq_q];
  assign oldest_read = (oldest.kind == TokRow);
  assign unit_last   = !oldest_read || (consumed_beat_q == oldest.last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seq_q    <= '0;
      release_seq_q  <= '0;
      consumed_beat_q <= '0;
    end else begin
      if (take) begin
        write_seq_q <= write_seq_q + seq_t'(1);
      end
      if (rel_fire) begin
        release_seq_q   <= release_seq_q + seq_t'(unit_last);
        consumed_beat_q <= unit_last ? '0 : consumed_beat_q + beat_t'(1);
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      issued_q[write_seq_q] <= '{
          kind: req_i.tok.kind,
          job: req_i.tok.job,
          bag: req_i.tok.bag[7:0],
          beat_base: req_i.tok.beat_base,
          last: beat_t'(req_i.beats - BeatCountWidth'(1)),
          tag: u_dut.next_tag_q,
          address: req_i.addr[3:0],
          base: u_dut.write_slot_q
      };
    end
  end

`ifdef ION_FV_TAG_MAP
  // Tags and beats of the reads in flight
  logic  [Tags-1:0] live_tags;
  logic  [     7:0] live_beats;
  logic  [     3:0] reads_in_flight;
  logic  [     3:0] reads_after     [16];
  slot_t            beats_after     [16];

  always_comb begin
    live_tags       = '0;
    live_beats      = '0;
    reads_in_flight = '0;
    for (int offset = 15; offset >= 0; offset--) begin
      reads_after[offset] = 4'(reads_in_flight);
      beats_after[offset] = slot_t'(live_beats);
      if (seq_t'(offset) < seq_t'(write_seq_q - release_seq_q)
          && issued_q[release_seq_q+seq_t'(offset)].kind == TokRow) begin
        live_tags[issued_q[release_seq_q+seq_t'(offset)].tag] = 1'b1;
        live_beats = live_beats + 8'(issued_q[release_seq_q+seq_t'(offset)].last) + 8'd1;
        reads_in_flight = reads_in_flight + 4'd1;
        reads_after[offset] = 4'(reads_in_flight);
        beats_after[offset] = slot_t'(live_beats);
      end
    end
  end
`endif

`ifdef ION_FV_RETURN_MAP
  // Reads whose AR has not left
  logic  [Tags-1:0] pending_tags;
  slot_t            pending_beats;
  tag_t             ar_tag_after;

  assign ar_tag_after = ar_tag_q + tag_t'(1);

  // Reads with beats still to return or to write
  logic [Tags-1:0] returning_tags;

  always_comb begin
    returning_tags = '0;
    for (int id = 0; id < Ids; id++) begin
      for (int entry = 0; entry < ReadsPerId; entry++) begin
        if (2'(entry) < mem_count_q[id]) begin
          returning_tags[mem_q[id][entry].tag] = 1'b1;
        end
      end
    end
    if (u_dut.write_valid_q && u_dut.write_last_q) begin
      returning_tags[u_dut.write_tag_q] = 1'b1;
    end
  end

  logic    ar_index       [16];
  issued_t pending_oldest;

  always_comb begin
    pending_tags   = '0;
    pending_beats  = '0;
    pending_oldest = '0;
    for (int offset = 0; offset < 16; offset++) begin
      ar_index[offset] = u_dut.u_ar.read_pointer
          + 1'(32'(u_dut.u_ar.fill) - 32'(reads_after[offset]));
      if (seq_t'(offset) < seq_t'(write_seq_q - release_seq_q)
          && issued_q[release_seq_q+seq_t'(offset)].kind == TokRow
          && 32'(reads_after[offset]) == 32'(u_dut.u_ar.fill)) begin
        pending_oldest = issued_q[release_seq_q+seq_t'(offset)];
      end
    end
    for (int offset = 0; offset < 16; offset++) begin
      if (seq_t'(offset) < seq_t'(write_seq_q - release_seq_q)
          && issued_q[release_seq_q+seq_t'(offset)].kind == TokRow
          && 32'(reads_after[offset]) <= 32'(u_dut.u_ar.fill)) begin
        pending_tags[issued_q[release_seq_q+seq_t'(offset)].tag] = 1'b1;
        pending_beats = pending_beats + slot_t'(issued_q[release_seq_q+seq_t'(offset)].last)
            + slot_t'(1);
      end
    end
  end
`endif

  // Match a release queue word against an issued request
  function automatic logic same_request(input logic [EntryWidth-1:0] word, input issued_t want);
    ion_tok_t tok;
    tok = ion_tok_t'(word[EntryWidth-1-:TokWidth]);
    return (tok.kind == want.kind) && (tok.job == want.job) && (tok.bag[7:0] == want.bag)
        && (tok.beat_base == want.beat_base)
        && ((want.kind != TokRow) || (word[RowBeatWidth-1:0] == want.last))
        && ((want.kind != TokRow) || (word[RowBeatWidth+:$clog2(
        Tags
    )] == want.tag));
  endfunction

  // Where each issued request sits: queue words, the word being read, the read-ahead, the output
  logic [2:0] queued;
  seq_t       read_seq;
  seq_t       ahead_seq;
  logic [1:0] ahead_count;
  seq_t       head_seq;

  assign queued      = 3'(QueueDepth) - 3'(u_dut.free_entries_q);
  assign read_seq    = write_seq_q - seq_t'(queued);
  assign ahead_count = 2'(u_dut.prefetch_count);
  assign ahead_seq   = read_seq - seq_t'(u_dut.queue_data_valid_q);
  assign head_seq    = ahead_seq - seq_t'(ahead_count);

  // Invariants that carry the induction step
`ifdef ION_FV_INVARIANTS
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!first_q);
      assert (u_dut.free_entries_q <= 3'(QueueDepth));
      assert (u_dut.queue_write_q == write_seq_q[1:0]);
      assert (u_dut.queue_read_q == read_seq[1:0]);
      assert (seq_t'(write_seq_q - release_seq_q) <= seq_t'(QueueDepth + 5));
      assert (u_dut.prefetch_count <= 2'd3);
      if (u_dut.head_valid) begin
        assert (u_dut.head_done_q == u_dut.head_done);
      end
      assert (32'(u_dut.prefetch_count) + 32'(u_dut.queue_data_valid_q) <= 3);
      for (int offset = 0; offset < QueueDepth; offset++) begin
        if (3'(offset) < queued) begin
          assert (same_request(
              u_dut.u_queue.gen_flops.storage[2'(read_seq)+2'(offset)],
              issued_q[read_seq+seq_t'(offset)]
          ));
        end
      end
      if (u_dut.queue_data_valid_q) begin
        assert (same_request(u_dut.u_queue.rd_data, issued_q[read_seq-seq_t'(1)]));
      end
      for (int offset = 0; offset < 3; offset++) begin
        if (2'(offset) < ahead_count) begin
          assert (same_request(u_dut.ahead_q[offset], issued_q[head_seq+seq_t'(offset)]));
        end
      end
      if (u_dut.out_valid_q) begin
        assert (u_dut.out_tok_q.kind == oldest.kind && u_dut.out_tok_q.job == oldest.job
                && u_dut.out_tok_q.bag[7:0] == oldest.bag
                && u_dut.out_tok_q.beat_base == oldest.beat_base);
        if (oldest_read) begin
          assert (u_dut.out_beat_q == oldest.beat_base + consumed_beat_q);
        end
        if (unit_last) begin
          assert (head_seq == release_seq_q + seq_t'(1) && u_dut.release_beat_q == '0);
        end else begin
          assert (head_seq == release_seq_q && u_dut.release_beat_q == consumed_beat_q + beat_t'(1));
        end
      end else begin
        assert (head_seq == release_seq_q && u_dut.release_beat_q == consumed_beat_q);
      end
      if (u_dut.out_valid_q) begin
        assert (write_seq_q != release_seq_q);
      end
      if ((u_dut.out_valid_q && !unit_last) || (!u_dut.out_valid_q && consumed_beat_q != '0)) begin
        assert (ahead_count != '0);
      end
      if (!oldest_read || write_seq_q == release_seq_q) begin
        assert (consumed_beat_q == '0);
      end else begin
        assert (consumed_beat_q <= oldest.last);
      end
      if (ahead_count != '0 && oldest_read && head_seq == release_seq_q) begin
        assert (u_dut.release_beat_q <= oldest.last);
      end
`ifdef ION_FV_TAG_MAP
      if (u_dut.out_valid_q) begin
        assert (u_dut.out_frees_q == (oldest_read && unit_last));
        if (oldest_read) begin
          assert (u_dut.out_tag_q == oldest.tag);
          assert (u_dut.out_size_q == 5'(oldest.last) + 5'd1);
        end
      end
      assert (tag_live_q == live_tags);
      assert (8'(beats_live_q) == live_beats);
      assert (reads_in_flight <= 4'(Tags));
      assert (32'(u_dut.free_tags_q) + 32'(reads_in_flight) == Tags);
      assert (32'(u_dut.free_beats_q) + 32'(live_beats) == Beats);
      for (int offset = 0; offset < 16; offset++) begin
        if (seq_t'(offset) < seq_t'(write_seq_q - release_seq_q)
            && issued_q[release_seq_q+seq_t'(offset)].kind == TokRow) begin
          assert (issued_q[release_seq_q+seq_t'(offset)].tag == u_dut.next_tag_q - tag_t'(reads_after[offset]));
        end
      end
`endif
`ifdef ION_FV_RETURN_MAP
      assert (u_dut.u_ar.fill <= 2'd2);
      assert (u_dut.u_ar.write_pointer == u_dut.u_ar.read_pointer + 1'(u_dut.u_ar.fill));
      assert (reads_q == 3'(u_dut.u_ar.fill));
      assert (4'(u_dut.u_ar.fill) <= reads_in_flight);
      assert (ar_tag_q == u_dut.next_tag_q - tag_t'(u_dut.u_ar.fill));
      assert (ar_slot_q == u_dut.write_slot_q - pending_beats);
      for (int offset = 0; offset < 16; offset++) begin
        if (seq_t'(offset) < seq_t'(write_seq_q - release_seq_q)
            && issued_q[release_seq_q+seq_t'(offset)].kind == TokRow) begin
          assert (u_dut.tag_base_q[issued_q[release_seq_q+seq_t'(offset)].tag]
                  == issued_q[release_seq_q+seq_t'(offset)].base);
          assert (issued_q[release_seq_q+seq_t'(offset)].base
                  == u_dut.write_slot_q - beats_after[offset]);
          assert (u_dut.tag_done_q[issued_q[release_seq_q+seq_t'(offset)].tag]
                  == !(pending_tags[issued_q[release_seq_q+seq_t'(offset)].tag]
                       || returning_tags[issued_q[release_seq_q+seq_t'(offset)].tag]));
          assert (u_dut.tag_last_beat_q[issued_q[release_seq_q+seq_t'(offset)].tag]
                  == issued_q[release_seq_q+seq_t'(offset)].last);
          if (32'(reads_after[offset]) <= 32'(u_dut.u_ar.fill)) begin
            assert (u_dut.u_ar.storage[ar_index[offset]].id
                    == IdWidth'(issued_q[release_seq_q+seq_t'(offset)].tag[0]));
            assert (u_dut.u_ar.storage[ar_index[offset]].len
                    == 8'(issued_q[release_seq_q+seq_t'(offset)].last));
            assert (u_dut.u_ar.storage[ar_index[offset]].addr[3:0]
                    == issued_q[release_seq_q+seq_t'(offset)].address);
          end
        end
      end
      if (oldest_read && write_seq_q != release_seq_q
          && (u_dut.out_valid_q || consumed_beat_q != '0)) begin
        assert (u_dut.tag_done_q[oldest.tag]);
      end
      if (u_dut.write_valid_q && u_dut.write_last_q) begin
        assert (live_tags[u_dut.write_tag_q] && !pending_tags[u_dut.write_tag_q]);
        for (int id = 0; id < Ids; id++) begin
          for (int entry = 0; entry < ReadsPerId; entry++) begin
            if (2'(entry) < mem_count_q[id]) begin
              assert (mem_q[id][entry].tag != u_dut.write_tag_q);
            end
          end
        end
      end
      for (int id = 0; id < Ids; id++) begin
        assert (mem_count_q[id] <= 2'(ReadsPerId));
        assert (mem_beat_q[id] == u_dut.beat_q[id]);
        assert (u_dut.lane_q[id] + 1'(mem_count_q[id])
                == ((ar_tag_q[0] == 1'(id)) ? ar_tag_q[1] : ar_tag_after[1]));
        if (mem_count_q[id] == '0) begin
          assert (mem_beat_q[id] == '0);
        end else begin
          assert (mem_beat_q[id] <= mem_q[id][0].last);
        end
        for (int entry = 0; entry < ReadsPerId; entry++) begin
          if (2'(entry) < mem_count_q[id]) begin
            assert (mem_q[id][entry].tag == {u_dut.lane_q[id] + 1'(entry), 1'(id)});
            assert (mem_q[id][entry].base == u_dut.tag_base_q[mem_q[id][entry].tag]);
            assert (mem_q[id][entry].last == u_dut.tag_last_beat_q[mem_q[id][entry].tag]);
            assert (live_tags[mem_q[id][entry].tag] && !pending_tags[mem_q[id][entry].tag]);
            for (int other = 0; other < entry; other++) begin
              assert (mem_q[id][other].tag != mem_q[id][entry].tag);
            end
          end
        end
      end
`endif
    end
  end
`endif
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ION_FV_ORDER
      // Release is in issue order, each unit once, with its own fields and beat number
      if (rel_fire) begin
        assert (write_seq_q != release_seq_q);
        assert (rel_o.tok.kind == oldest.kind);
        assert (rel_o.tok.job == oldest.job);
        assert (rel_o.tok.bag[7:0] == oldest.bag);
        if (oldest_read) begin
          assert (rel_o.beat == oldest.beat_base + consumed_beat_q);
        end
      end
`endif

`ifdef ION_FV_DATA
      // Released beats carry their own read's data and error
      if (trk_unit) begin
        if (trk_read_q) begin
          assert (rel_o.data[7:0] == {trk_address_q, trk_sent_q});
          assert (rel_o.err == trk_err_q);
        end else begin
          assert (!rel_o.err);
        end
      end
`endif

`ifdef ION_FV_RETURN
      // Reads leave in issue order with their own address and length, within each ID's share
      if (ar_fire) begin
        assert (reads_q != '0);
        assert (row_ar_o.id == IdWidth'(pending_oldest.tag[0]));
        assert (row_ar_o.addr[3:0] == pending_oldest.address);
        assert (row_ar_o.len == 8'(pending_oldest.last));
        assert (mem_count_q[ar_id] < 2'(ReadsPerId));
      end

      // Returning beats land in their own tag's slots
      if (row_r_valid_i) begin
        assert (u_dut.r_tag == r_read.tag);
        assert (u_dut.r_slot == r_read.base + slot_t'(mem_beat_q[r_pick]));
      end
`endif

`ifdef ION_FV_TAGS
      // Tags and beats are freed once
      if (u_dut.issue) begin
        assert (!tag_live_q[u_dut.next_tag_q]);
      end
      if (u_dut.tag_freed) begin
        assert (tag_live_q[u_dut.out_tag_q]);
      end
      assert (32'(u_dut.free_tags_q) + $countones(tag_live_q) == Tags);
      assert (32'(u_dut.free_beats_q) + 32'(beats_live_q) == Beats);
`endif

`ifdef ION_FV_PROGRESS
      // A complete head entry leaves within the bound
      assert (head_wait_q < 6'(ReleaseBound));
`endif
    end
  end

endmodule
