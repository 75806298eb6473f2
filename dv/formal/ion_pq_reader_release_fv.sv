// PQ reader release proof

module ion_pq_reader_release_fv
  import ion_pq_pkg::*;
  import ion_pq_reader_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   push_valid,
    input rd_entry_t                              push_entry,
    input logic                                   r_offer,
    input logic       [DataIdWidth-1:0]           r_pick,
    input logic       [  DataWidth-1:0]           r_data,
    input logic       [            1:0]           r_resp,
    input pq_shape_t  [      Slots-1:0]           shape,
    input pq_status_t [      Slots-1:0]           status,
    input logic                                   lut_in_ready,
    input logic                                   lut_done,
    input logic       [  ItemSlots-1:0][1:0]      credit_return,
    input logic                                   choose,
    input logic       [   LenWidth-1:0]           watch_beat
);

  // Release bounds once the watched unit heads the queue and may go: an end
  // token waits for the queue read-ahead, a beat has its entry read while
  // it comes back
  localparam int unsigned TokenBound = 3;
  localparam int unsigned BeatBound = 2;

  typedef logic [15:0] seq_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [BufAddrWidth-1:0] buf_addr_t;
  typedef logic [QueueCountWidth-1:0] credit_t;

  logic       [BeatCountWidth-1:0] free_beats;
  logic                            tag_free;
  logic                            entry_free;
  logic       [   DataIdWidth-1:0] next_id;
  logic                            data_r_valid;
  pq_rd_rsp_t                      data_r;
  logic                            err_valid;
  logic       [     SlotWidth-1:0] err_slot;
  pq_kind_e                        err_kind;
  logic                            end_valid;
  logic       [     SlotWidth-1:0] end_slot;
  pq_beat_t                        rel;
  logic                            lut_in_valid;
  logic                            scan_in_valid;

  ion_pq_reader_release u_dut (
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
      .shape        (shape),
      .status       (status),
      .err_valid    (err_valid),
      .err_slot     (err_slot),
      .err_kind     (err_kind),
      .end_valid    (end_valid),
      .end_slot     (end_slot),
      .rel          (rel),
      .lut_in_valid (lut_in_valid),
      .lut_in_ready (lut_in_ready),
      .scan_in_valid(scan_in_valid),
      .lut_done     (lut_done),
      .credit_return(credit_return)
  );

  // Start from reset, or from any idle state
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
`ifdef ION_FV_IDLE_START
    assume (rst_n);
`else
    assume (rst_n != first_q);
`endif
  end

  // Handshakes
  logic push_burst;
  logic push_token;
  logic release_beat;
  logic release_token;
  logic release_unit;

  assign push_burst    = push_valid && (push_entry.kind != KindEnd);
  assign push_token    = push_valid && (push_entry.kind == KindEnd);
  assign release_beat  = u_dut.free_slot;
  assign release_token = u_dut.go_token;
  assign release_unit  = release_beat || release_token;

  // Issue, allocation and release, counted from the start
  seq_t beats_q;
  seq_t freed_q;
  seq_t bursts_q;
  seq_t released_bursts_q;
  seq_t tokens_q;
  seq_t released_tokens_q;
  seq_t push_beats;
  seq_t reserved;
  seq_t tags_held;
  seq_t tokens_held;

  assign push_beats  = seq_t'(push_entry.len) + seq_t'(1);
  assign reserved    = beats_q - freed_q;
  assign tags_held   = bursts_q - released_bursts_q;
  assign tokens_held = tokens_q - released_tokens_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q           <= '0;
      freed_q           <= '0;
      bursts_q          <= '0;
      released_bursts_q <= '0;
      tokens_q          <= '0;
      released_tokens_q <= '0;
    end else begin
      if (push_burst) begin
        beats_q  <= beats_q + push_beats;
        bursts_q <= bursts_q + seq_t'(1);
      end
      if (push_token) begin
        tokens_q <= tokens_q + seq_t'(1);
      end
      if (release_beat) begin
        freed_q <= freed_q + seq_t'(1);
        if (u_dut.burst_end) begin
          released_bursts_q <= released_bursts_q + seq_t'(1);
        end
      end
      if (release_token) begin
        released_tokens_q <= released_tokens_q + seq_t'(1);
      end
    end
  end

  // Issuer: a burst needs a tag, a queue entry and a slot for every beat
  always @(posedge clk) begin
    if (rst_n && push_valid) begin
      assume (entry_free);
      if (push_burst) begin
        assume (tag_free && push_beats <= seq_t'(free_beats));
      end
    end
  end

  // Memory: reads return in order within an ID and in any order across IDs,
  // with any data and response code and any gap
  len_t  burst_len_q   [Tags];
  lane_t memory_lane_q [DataIds];
  len_t  memory_beat_q [DataIds];
  logic [4:0] memory_reads_q [DataIds];
  tag_t  r_tag;

  assign r_tag        = {memory_lane_q[r_pick], r_pick};
  assign data_r_valid = r_offer && (memory_reads_q[r_pick] != '0);

  always_comb begin
    data_r      = '0;
    data_r.id   = IdWidth'(r_pick);
    data_r.data = r_data;
    data_r.resp = r_resp;
    data_r.last = (memory_beat_q[r_pick] == burst_len_q[r_tag]);
  end

  always @(posedge clk) begin
    if (push_burst) begin
      burst_len_q[bursts_q[TagWidth-1:0]] <= push_entry.len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < DataIds; id++) begin
        memory_lane_q[id]  <= '0;
        memory_beat_q[id]  <= '0;
        memory_reads_q[id] <= '0;
      end
    end else begin
      for (int unsigned id = 0; id < DataIds; id++) begin
        if (data_r_valid && r_pick == DataIdWidth'(id)) begin
          if (data_r.last) begin
            memory_lane_q[id] <= memory_lane_q[id] + lane_t'(1);
            memory_beat_q[id] <= '0;
          end else begin
            memory_beat_q[id] <= memory_beat_q[id] + len_t'(1);
          end
        end
        memory_reads_q[id] <= memory_reads_q[id]
            + 5'(push_burst && bursts_q[DataIdWidth-1:0] == DataIdWidth'(id))
            - 5'(data_r_valid && r_pick == DataIdWidth'(id) && data_r.last);
      end
    end
  end

  // Builder and top-k: lut_done answers a codebook's last beat, and credits
  // come back only for the live item slots of code beats sent
  logic [ItemSlots-1:0][5:0] held_q;
  logic [ItemSlots-1:0]      sent_live;

  assign sent_live = (scan_in_valid && rel.tag.kind == KindCodes) ?
      live_slots(rel.tag.shape.sub) : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        held_q[queue] <= held_q[queue] + 6'(sent_live[queue]) - 6'(credit_return[queue]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lut_done) begin
        assume (u_dut.gate_q);
      end
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        assume (credit_return[queue] != 2'd3 && 6'(credit_return[queue]) <= held_q[queue]);
      end
    end
  end

  // Follow one unit, a beat of a burst or an end token, chosen by the solver
  // at its issue, counting the units issued ahead of it
  logic                   watch_chosen_q;
  logic                   watch_active_q;
  logic                   watch_token_q;
  rd_entry_t              watch_entry_q;
  len_t                   watch_beat_q;
  buf_addr_t              watch_addr_q;
  tag_t                   watch_tag_q;
  logic            [10:0] watch_ahead_q;
  logic                   watch_arrived_q;
  logic [DataWidth-1:0]   watch_data_q;
  logic                   watch_out_q;
  logic                   watch_start;
  logic                   watch_release;
  logic                   watch_arrive;
  logic            [10:0] units_ahead;

  assign units_ahead = 11'(reserved) + 11'(tokens_held) - 11'(release_unit);
  assign watch_start = choose && !watch_chosen_q
                       && (push_token || (push_burst && watch_beat <= push_entry.len));
  assign watch_release = watch_active_q && release_unit && (watch_ahead_q == '0);
  assign watch_arrive  = watch_active_q && !watch_token_q && data_r_valid
                         && r_tag == watch_tag_q && memory_beat_q[r_pick] == watch_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_chosen_q  <= 1'b0;
      watch_active_q  <= 1'b0;
      watch_token_q   <= 1'b0;
      watch_entry_q   <= '0;
      watch_beat_q    <= '0;
      watch_addr_q    <= '0;
      watch_tag_q     <= '0;
      watch_ahead_q   <= '0;
      watch_arrived_q <= 1'b0;
      watch_data_q    <= '0;
      watch_out_q     <= 1'b0;
    end else begin
      watch_out_q <= watch_release && release_beat && u_dut.go_beat;
      if (watch_start) begin
        watch_chosen_q  <= 1'b1;
        watch_active_q  <= 1'b1;
        watch_token_q   <= push_token;
        watch_entry_q   <= push_entry;
        watch_beat_q    <= push_token ? '0 : watch_beat;
        watch_addr_q    <= buf_addr_t'(beats_q) + buf_addr_t'(watch_beat);
        watch_tag_q     <= bursts_q[TagWidth-1:0];
        watch_ahead_q   <= units_ahead + (push_token ? 11'd0 : 11'(watch_beat));
        watch_arrived_q <= 1'b0;
      end else if (watch_active_q) begin
        if (watch_release) begin
          watch_active_q <= 1'b0;
        end else if (release_unit) begin
          watch_ahead_q <= watch_ahead_q - 11'd1;
        end
        if (watch_arrive) begin
          watch_arrived_q <= 1'b1;
          watch_data_q    <= r_data;
        end
      end
    end
  end

  // Cycles the watched unit waits at the head while it may go
  logic       watch_may_go;
  logic [3:0] watch_wait_q;

  always_comb begin
    watch_may_go = watch_active_q && (watch_ahead_q == '0) && lut_in_ready && !u_dut.gate_q
                   && (watch_token_q || watch_arrived_q);
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      if (u_dut.credits_q[queue] == '0) begin
        watch_may_go = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_wait_q <= '0;
    end else if (watch_may_go && !watch_release) begin
      watch_wait_q <= (watch_wait_q == 4'hF) ? watch_wait_q : watch_wait_q + 4'd1;
    end else begin
      watch_wait_q <= '0;
    end
  end

`ifdef ION_FV_IDLE_START
  // Any idle state: nothing reserved, issued or held, every pointer anywhere,
  // each ID's lane at the next tag that will use it, and any data left in
  // the buffer, the tag table and the queue
  always @(posedge clk) begin
    if (first_q) begin
      assume (u_dut.free_beats_q == BeatCountWidth'(BufBeats));
      assume (u_dut.free_tags_q == TagCountWidth'(Tags));
      assume (u_dut.free_entries_q == EntryCountWidth'(Entries));
      assume (u_dut.alloc_addr_q == u_dut.read_addr_q);
      assume (u_dut.read_next_q == u_dut.read_addr_q + buf_addr_t'(1));
      assume (u_dut.buffer_read_addr_q == u_dut.read_addr_q);
      assume (u_dut.read_beat_q == '0 && !u_dut.arrived_q && u_dut.written_q == '0);
      assume (u_dut.entry_write_q == u_dut.entry_read_q && !u_dut.entry_data_valid_q);
      assume (u_dut.u_prefetch.fill == '0
              && u_dut.u_prefetch.write_pointer == u_dut.u_prefetch.read_pointer);
      assume (u_dut.u_prefetch.read_pointer < 2'd3);
      assume (!u_dut.write_valid_q);
      for (int unsigned id = 0; id < DataIds; id++) begin
        assume (u_dut.arrive_beat_q[id] == '0);
        assume (tag_t'({u_dut.lane_q[id], DataIdWidth'(id)} - u_dut.next_tag_q) < tag_t'(DataIds));
        assume (memory_lane_q[id] == u_dut.lane_q[id] && memory_beat_q[id] == '0
                && memory_reads_q[id] == '0);
      end
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        assume (32'(u_dut.credits_q[queue]) + 32'(held_q[queue]) == QueueDepth);
      end
      assume (beats_q == freed_q && buf_addr_t'(beats_q) == u_dut.alloc_addr_q);
      assume (bursts_q == released_bursts_q && tag_t'(bursts_q) == u_dut.next_tag_q);
      assume (tokens_q == released_tokens_q);
      assume (!watch_chosen_q && !watch_active_q && watch_wait_q == '0);
    end
  end
`endif

  // Checks
  always @(posedge clk) begin
    if (rst_n && !first_q) begin
`ifdef ION_FV_ORDER
      // Units leave in issue order, each once: the release at which nothing
      // is left ahead of the watched unit is that unit, with its own slot,
      // kind, job and beat
      if (watch_release) begin
        if (watch_token_q) begin
          assert (release_token && u_dut.head.slot == watch_entry_q.slot);
        end else begin
          assert (release_beat && u_dut.read_addr_q == watch_addr_q);
          assert (u_dut.head.kind == watch_entry_q.kind && u_dut.head.slot == watch_entry_q.slot);
          assert (u_dut.head.beat == watch_entry_q.beat && u_dut.head.len == watch_entry_q.len);
          assert (u_dut.read_beat_q == watch_beat_q);
        end
      end
      if (watch_active_q && !watch_token_q && release_beat && watch_ahead_q != '0) begin
        assert (u_dut.read_addr_q != watch_addr_q);
      end
`endif

`ifdef ION_FV_DATA
      // A beat leaves only after it arrived, and carries the data that
      // arrived in its slot with its own tag
      if (watch_release && !watch_token_q) begin
        assert (watch_arrived_q);
      end
      if (watch_out_q) begin
        assert (u_dut.out_valid_q && rel.data == watch_data_q);
        assert (rel.tag.kind == watch_entry_q.kind && rel.tag.slot == watch_entry_q.slot);
        assert (rel.tag.beat == BeatIdxWidth'(watch_entry_q.beat + run_t'(watch_beat_q)));
        assert (rel.tag.first == (watch_entry_q.first && watch_beat_q == '0));
        assert (rel.tag.last == (watch_entry_q.last && watch_beat_q == watch_entry_q.len));
      end
      if (watch_arrive) begin
        assert (u_dut.r_addr == watch_addr_q);
      end
`endif

`ifdef ION_FV_RESERVE
      // The free counts of slots and tags are exact, so neither is ever
      // over-reserved, no slot is freed that was not reserved, and a
      // returning beat lands in a reserved slot that holds no beat
      assert (reserved <= seq_t'(BufBeats) && tags_held <= seq_t'(Tags));
      assert (32'(u_dut.free_beats_q) + 32'(reserved) == BufBeats);
      assert (32'(u_dut.free_tags_q) + 32'(tags_held) == Tags);
      if (release_beat) begin
        assert (reserved != '0);
      end
      if (data_r_valid) begin
        assert (seq_t'(buf_addr_t'(u_dut.r_addr - u_dut.read_addr_q)) < reserved);
        assert (!u_dut.written_q[u_dut.r_addr]
                && !(u_dut.write_valid_q && u_dut.write_addr_q == u_dut.r_addr));
      end
`endif

`ifdef ION_FV_PROGRESS
      // Once the watched unit heads the queue, has arrived, and the builder,
      // the LUT interlock and the credits let it go, it leaves within the bound
      assert (watch_wait_q < 4'(watch_token_q ? TokenBound : BeatBound));
`endif
    end
  end

`ifdef ION_FV_REACH
  // Show that the depths reach the cases the checks are about
  logic watch_passed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_passed_q <= 1'b0;
    end else if (watch_start) begin
      watch_passed_q <= 1'b0;
    end else if (watch_arrive && u_dut.read_addr_q != watch_addr_q
                 && !u_dut.written_q[u_dut.read_addr_q]
                 && !(u_dut.write_valid_q && u_dut.write_addr_q == u_dut.read_addr_q)) begin
      watch_passed_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_q) begin
      cover (watch_release && release_beat && u_dut.go_beat && watch_passed_q);
      cover (watch_release && release_beat && watch_addr_q < buf_addr_t'(watch_beat_q));
      cover (watch_release && release_token);
      cover (watch_release && u_dut.go_bubble);
      cover (watch_token_q && watch_wait_q == 4'(TokenBound - 1));
      cover (!watch_token_q && watch_wait_q == 4'(BeatBound - 1));
    end
  end
`endif

endmodule
