// Descriptor fetch

module ion_ctrl_fetch
  import ion_pkg::*;
#(
    parameter ion_cfg_t Cfg = IonCfgS
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [    AddrWidth-1:0] ring_desc_base_i[Cfg.num_rings],
    input  logic        [              3:0] ring_size_i     [Cfg.num_rings],
    input  logic        [    AddrWidth-1:0] ring_cpl_base_i [Cfg.num_rings],
    input  logic        [     SeqWidth-1:0] ring_prod_i     [Cfg.num_rings],
    input  logic        [              3:0] ring_weight_i   [Cfg.num_rings],
    input  logic        [Cfg.num_rings-1:0] ring_fetch_en_i,
    input  logic        [Cfg.num_rings-1:0] ring_reset_i,
    output logic        [     SeqWidth-1:0] ring_cons_o     [Cfg.num_rings],
    output logic        [Cfg.num_rings-1:0] ring_busy_o,
    output logic        [Cfg.num_rings-1:0] desc_err_o,
    output logic                            desc_ar_valid_o,
    input  logic                            desc_ar_ready_i,
    output ion_rd_req_t                     desc_ar_o,
    input  logic                            desc_r_valid_i,
    input  ion_rd_rsp_t                     desc_r_i,
    output logic                            head_valid_o,
    input  logic                            head_ready_i,
    output ion_job_t                        head_o
);

  localparam int unsigned Rings = Cfg.num_rings;
  localparam int unsigned QueueDepth = Cfg.desc_queue_depth;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned DescLow = 6;
  localparam int unsigned CplLow = 5;
  localparam int unsigned CplSplit = CplLow + SeqWidth;
  localparam int unsigned PageLow = 12;
  localparam int unsigned PageDescWidth = PageLow - DescLow;
  localparam int unsigned RoomWidth = SeqWidth + 1;
  localparam int unsigned DepthBits = $clog2(QueueDepth);
  localparam logic [1:0] ModeInvalid = 2'd3;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AddrWidth-1:CplSplit] cpl_upper_t;
  typedef logic [SeqWidth-1:DepthBits] seq_upper_t;
  typedef logic [RoomWidth-1:0] room_t;

  typedef struct packed {
    logic [RingWidth-1:0]      ring;
    logic [SeqWidth-1:0]       seq;
    count_t                    count;
    logic [AddrWidth-1:CplLow] cpl;
    logic [AddrWidth-1:CplLow] cpl_next;
  } read_info_t;

  typedef struct packed {
    logic [TableWidth-1:0] table_id;
    logic [1:0]            mode;
    logic                  fmt;
    logic [31:0]           num_bags;
    logic [AddrWidth-1:0]  offsets_addr;
    logic [AddrWidth-1:0]  index_addr;
    logic [AddrWidth-1:0]  weight_addr;
  } low_beat_t;

  typedef enum logic [1:0] {
    StPick,
    StSetup,
    StAddr,
    StIssue
  } state_e;

  // Turn and read state
  state_e                           state_q;
  logic       [      RingWidth-1:0] ring_q;
  logic       [      RingWidth-1:0] last_ring_q;
  logic       [                3:0] turn_left_q;
  logic       [       SeqWidth-1:0] cons_q               [Rings];
  seq_upper_t                       cons_next_q          [Rings];
  count_t                           pending_q            [Rings];
  count_t                           reserved_q;
  logic       [       SeqWidth-1:0] index_q;
  logic       [       SeqWidth-1:0] seq_q;
  logic       [AddrWidth-1:DescLow] base_q;
  logic       [ AddrWidth-1:CplLow] cpl_base_q;
  cpl_upper_t                       cpl_upper_q;
  room_t                            ring_room_q;
  count_t                           ring_cap_q;
  count_t                           turn_cap_q;
  count_t                           count_q;
  logic       [      AddrWidth-1:0] ar_addr_q;
  logic       [ AddrWidth-1:CplLow] ar_cpl_q;

  // Ring choice
  logic       [          Rings-1:0] eligible;
  logic       [          Rings-1:0] after_last;
  logic       [          Rings-1:0] pick_pool;
  logic       [          Rings-1:0] pick_one;
  logic       [          Rings-1:0] pick_before;
  logic                             pick_found;
  logic       [      RingWidth-1:0] pick_ring;
  count_t                           free_entries;
  logic                             turn_ok;
  logic       [       SeqWidth-1:0] setup_mask;
  logic       [       SeqWidth-1:0] setup_index;
  room_t                            setup_ring_room;
  count_t                           setup_register_limit;
  (* keep *)
  count_t                           ring_limit           [Rings];
  count_t                           setup_ring_limit;
  logic                             ar_fire;

  // Response assembly
  logic                             info_push;
  logic                             info_ready;
  read_info_t                       info_in;
  logic                             info_valid;
  logic                             info_pop;
  read_info_t                       info;
  logic       [     CountWidth-1:0] info_count;
  logic                             beat_high_q;
  count_t                           desc_num_q;
  logic       [       SeqWidth-1:0] seq_run_q;
  logic       [ AddrWidth-1:CplLow] cpl_run_q;
  low_beat_t                        low_beat_q;
  logic                             low_err_q;
  logic       [       SeqWidth-1:0] desc_seq;
  logic       [ AddrWidth-1:CplLow] desc_cpl;
  logic       [         SeqWidth:0] cpl_low_sum;
  logic       [ AddrWidth-1:CplLow] cpl_sum;
  logic       [ AddrWidth-1:CplLow] cpl_next;
  logic                             desc_done;
  logic                             desc_err;
  logic                             desc_bad;
  logic       [                1:0] raw_mode;
  logic       [      AddrWidth-1:0] raw_offsets;
  logic       [      AddrWidth-1:0] raw_index;
  logic       [      AddrWidth-1:0] raw_weight;
  logic       [      AddrWidth-1:0] raw_out;
  logic       [               31:0] raw_out_stride;
  ion_job_t                         entry;
  logic                             queue_ready;
  logic       [     CountWidth-1:0] queue_count;
  logic                             queue_pop;

  // Clip a count of descriptors to what one read may take
  function automatic count_t clip(input room_t room);
    return (room > room_t'(QueueDepth)) ? count_t'(QueueDepth) : count_t'(room);
  endfunction

  // Pick the smaller of two counts
  function automatic count_t least(input count_t left, input count_t right);
    return (right < left) ? right : left;
  endfunction

  // Find rings that may fetch
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_eligible
    assign eligible[ring] = ring_fetch_en_i[ring] && (ring_prod_i[ring] != cons_q[ring]);
    assign ring_cons_o[ring] = cons_q[ring];
    assign ring_busy_o[ring] = (pending_q[ring] != '0) ||
        ((state_q != StPick) && (ring_q == RingWidth'(ring)));
  end

  // Pick the next ring after the last one served
  // The search runs over a mask of the rings after the last one rather than
  // over ring numbers counted from it, which keeps adders out of the search.
  assign after_last = {Rings{1'b1}} << (32'(last_ring_q) + 1);
  assign pick_pool  = ((eligible & after_last) != '0) ? (eligible & after_last) : eligible;
  assign pick_found = (eligible != '0);

  for (genvar ring = 0; ring < Rings; ring++) begin : gen_pick
    assign pick_one[ring] = pick_pool[ring] && !pick_before[ring];
    if (ring == 0) begin : gen_first
      assign pick_before[ring] = 1'b0;
    end else begin : gen_next
      assign pick_before[ring] = pick_before[ring-1] || pick_pool[ring-1];
    end
  end

  always_comb begin
    pick_ring = last_ring_q;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (pick_one[ring]) begin
        pick_ring = RingWidth'(ring);
      end
    end
  end

  assign free_entries = count_t'(QueueDepth) - reserved_q;

  // Size the next read of the ring in its turn
  assign turn_ok = eligible[ring_q] && (turn_left_q != '0);
  assign setup_mask = SeqWidth'((RoomWidth'(1) << ring_size_i[ring_q]) - RoomWidth'(1));
  assign setup_index = cons_q[ring_q] & setup_mask;
  assign setup_ring_room = {1'b0, ~setup_index & setup_mask} + RoomWidth'(1);

  // Limit every ring's read before the ring select
  // The posted count, the ring room and the page room are formed for all rings at once, and only
  // their least passes the select of the ring in its turn. Each is clipped to the queue depth
  // without a carry through its full width: the posted count is below the depth only where the
  // producer index's upper part equals the consumer index's, or its registered successor after
  // a borrow from the low part, and the rooms are compared by their upper bits. The limits are
  // kept nets, or synthesis shares one set of logic behind the select.
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_ring_limit
    logic   [     SeqWidth-1:0] mask;
    logic   [     SeqWidth-1:0] index;
    logic   [     SeqWidth-1:0] free;
    logic   [    DepthBits-1:0] posted_low;
    logic                       posted_borrow;
    logic                       posted_small;
    count_t                     posted_clip;
    count_t                     ring_clip;
    logic   [PageDescWidth-1:0] page_slot;
    count_t                     page_clip;

    assign mask = SeqWidth'((RoomWidth'(1) << ring_size_i[ring]) - RoomWidth'(1));
    assign index = cons_q[ring] & mask;

    // Posted descriptors, up to the depth
    assign posted_low = ring_prod_i[ring][DepthBits-1:0] - cons_q[ring][DepthBits-1:0];
    assign posted_borrow = (ring_prod_i[ring][DepthBits-1:0] < cons_q[ring][DepthBits-1:0]);
    assign posted_small = posted_borrow ?
        (ring_prod_i[ring][SeqWidth-1:DepthBits] == cons_next_q[ring]) :
        (ring_prod_i[ring][SeqWidth-1:DepthBits] == cons_q[ring][SeqWidth-1:DepthBits]);
    assign posted_clip = posted_small ? count_t'(posted_low) : count_t'(QueueDepth);

    // Descriptors to the end of the ring, up to the depth
    assign free = ~index & mask;
    assign ring_clip = ((free[SeqWidth-1:DepthBits] != '0) || (&free[DepthBits-1:0])) ?
        count_t'(QueueDepth) : count_t'(free[DepthBits-1:0]) + count_t'(1);

    // Descriptors to the end of the page, up to the depth
    assign page_slot = ring_desc_base_i[ring][PageLow-1:DescLow] + index[PageDescWidth-1:0];
    assign page_clip = (&page_slot[PageDescWidth-1:DepthBits]) ?
        count_t'(QueueDepth) - count_t'(page_slot[DepthBits-1:0]) : count_t'(QueueDepth);

    assign ring_limit[ring] = least(least(posted_clip, ring_clip), page_clip);
  end

  // Select the ring's limit and the limit of the queue and the turn
  // Their least is taken in the address cycle, from registers, so that the
  // ring's limit passes no further compare after its select.
  assign setup_register_limit = least(free_entries, clip(RoomWidth'(turn_left_q)));
  assign setup_ring_limit = ring_limit[ring_q];

  assign ar_fire = desc_ar_valid_o && desc_ar_ready_i;

  // Add the index into the low part of the completion base
  // The upper part is taken as loaded or, on a carry, as loaded plus one, so
  // that the carry does not run on through it.
  assign cpl_low_sum = {1'b0, cpl_base_q[CplSplit-1:CplLow]} + {1'b0, index_q};
  assign cpl_sum = {
    cpl_low_sum[SeqWidth] ? cpl_upper_q : cpl_base_q[AddrWidth-1:CplSplit],
    cpl_low_sum[SeqWidth-1:0]
  };

  // Turn state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StPick;
      ring_q      <= '0;
      last_ring_q <= RingWidth'(Rings - 1);
      turn_left_q <= '0;
      index_q     <= '0;
      seq_q       <= '0;
      base_q      <= '0;
      cpl_base_q  <= '0;
      cpl_upper_q <= '0;
      ring_room_q <= '0;
      ring_cap_q  <= '0;
      turn_cap_q  <= '0;
      count_q     <= '0;
      ar_addr_q   <= '0;
      ar_cpl_q    <= '0;
    end else begin
      unique case (state_q)
        StPick: begin
          if (pick_found && free_entries != '0) begin
            state_q     <= StSetup;
            ring_q      <= pick_ring;
            last_ring_q <= pick_ring;
            turn_left_q <= (ring_weight_i[pick_ring] == '0) ? 4'd1 : ring_weight_i[pick_ring];
          end
        end
        StSetup: begin
          if (!turn_ok) begin
            state_q <= StPick;
          end else if (free_entries != '0) begin
            state_q     <= StAddr;
            index_q     <= setup_index;
            seq_q       <= cons_q[ring_q];
            base_q      <= ring_desc_base_i[ring_q][AddrWidth-1:DescLow];
            cpl_base_q  <= ring_cpl_base_i[ring_q][AddrWidth-1:CplLow];
            cpl_upper_q <= ring_cpl_base_i[ring_q][AddrWidth-1:CplSplit] + cpl_upper_t'(1);
            ring_room_q <= setup_ring_room;
            ring_cap_q  <= setup_ring_limit;
            turn_cap_q  <= setup_register_limit;
          end
        end
        StAddr: begin
          state_q   <= StIssue;
          ar_addr_q <= {base_q + (AddrWidth - DescLow)'(index_q), DescLow'(0)};
          ar_cpl_q  <= cpl_sum;
          count_q   <= least(ring_cap_q, turn_cap_q);
        end
        StIssue: begin
          if (desc_ar_ready_i) begin
            state_q     <= StSetup;
            turn_left_q <= turn_left_q - 4'(count_q);
          end
        end
      endcase
    end
  end

  // Read request
  assign desc_ar_valid_o = (state_q == StIssue);
  assign desc_ar_o.id    = DescId;
  assign desc_ar_o.addr  = ar_addr_q;
  assign desc_ar_o.len   = 8'({count_q, 1'b0} - 1);

  // Consumer indices and reservations
  assign queue_pop = head_valid_o && head_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (ar_fire ? count_q : '0) - count_t'(queue_pop);
    end
  end

  for (genvar ring = 0; ring < Rings; ring++) begin : gen_ring
    logic issue_here;
    logic pop_here;
    logic issue_carry;

    assign issue_here = ar_fire && (ring_q == RingWidth'(ring));
    assign pop_here = queue_pop && (head_o.ring == RingWidth'(ring));
    assign issue_carry = ((DepthBits + 1)'(cons_q[ring][DepthBits-1:0]) + (DepthBits + 1)'(count_q))
        >= (DepthBits + 1)'(QueueDepth);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cons_q[ring]      <= '0;
        cons_next_q[ring] <= seq_upper_t'(1);
        pending_q[ring]   <= '0;
      end else begin
        if (ring_reset_i[ring]) begin
          cons_q[ring]      <= '0;
          cons_next_q[ring] <= seq_upper_t'(1);
        end else if (issue_here) begin
          cons_q[ring]      <= cons_q[ring] + SeqWidth'(count_q);
          cons_next_q[ring] <= cons_next_q[ring] + seq_upper_t'(issue_carry);
        end
        pending_q[ring] <= pending_q[ring] + (issue_here ? count_q : '0) - count_t'(pop_here);
      end
    end
  end

  // Outstanding reads
  assign info_push        = ar_fire;
  assign info_in.ring     = ring_q;
  assign info_in.seq      = seq_q;
  assign info_in.count    = count_q;
  assign info_in.cpl      = ar_cpl_q;
  assign info_in.cpl_next = ar_cpl_q + (AddrWidth - CplLow)'(1);

  ion_fifo #(
      .data_t(read_info_t),
      .Depth (QueueDepth)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (info_push),
      .in_ready (info_ready),
      .in_data  (info_in),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info),
      .count    (info_count)
  );

  // Pair the two beats of each descriptor
  assign desc_done = desc_r_valid_i && beat_high_q;
  assign info_pop  = desc_done && (desc_num_q + count_t'(1) == info.count);
  assign desc_seq  = (desc_num_q == '0) ? info.seq : seq_run_q;
  assign desc_cpl  = (desc_num_q == '0) ? info.cpl : cpl_run_q;

  // Take a read's first next completion address from its own entry
  // It is stepped when the read is queued, so that no carry chain follows the
  // queue's read select.
  assign cpl_next  = (desc_num_q == '0) ? info.cpl_next : cpl_run_q + (AddrWidth - CplLow)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_high_q <= 1'b0;
      desc_num_q  <= '0;
      seq_run_q   <= '0;
      cpl_run_q   <= '0;
      low_err_q   <= 1'b0;
    end else if (desc_r_valid_i) begin
      beat_high_q <= !beat_high_q;
      if (!beat_high_q) begin
        low_err_q <= desc_r_i.resp[1];
      end else begin
        desc_num_q <= info_pop ? '0 : desc_num_q + count_t'(1);
        seq_run_q  <= desc_seq + SeqWidth'(1);
        cpl_run_q  <= cpl_next;
      end
    end
  end

  // Keep the first beat
  always_ff @(posedge clk) begin
    if (desc_r_valid_i && !beat_high_q) begin
      low_beat_q.table_id     <= desc_r_i.data[0+:TableWidth];
      low_beat_q.mode         <= desc_r_i.data[9:8];
      low_beat_q.fmt          <= desc_r_i.data[12];
      low_beat_q.num_bags     <= desc_r_i.data[32+:32];
      low_beat_q.offsets_addr <= desc_r_i.data[64+:AddrWidth];
      low_beat_q.index_addr   <= desc_r_i.data[128+:AddrWidth];
      low_beat_q.weight_addr  <= desc_r_i.data[192+:AddrWidth];
    end
  end

  // Check the descriptor
  assign desc_err = low_err_q || desc_r_i.resp[1];
  assign raw_mode = low_beat_q.mode;
  assign raw_offsets = low_beat_q.offsets_addr;
  assign raw_index = low_beat_q.index_addr;
  assign raw_weight = low_beat_q.weight_addr;
  assign raw_out = desc_r_i.data[0+:AddrWidth];
  assign raw_out_stride = desc_r_i.data[64+:32];
  assign desc_bad       = (raw_mode == ModeInvalid) || (raw_offsets[1:0] != '0) ||
      (raw_index[1:0] != '0) || ((raw_mode == ModeWeighted) && raw_weight[0]) ||
      (raw_out[4:0] != '0) || (raw_out_stride[4:0] != '0);

  // Build the queue entry
  always_comb begin
    entry                      = '0;
    entry.ring                 = info.ring;
    entry.seq                  = desc_seq;
    entry.cpl_addr             = {desc_cpl, CplLow'(0)};
    entry.status.desc_read_err = desc_err;
    entry.mode                 = ModeSum;
    if (!desc_err) begin
      entry.status.invalid_desc = desc_bad;
      entry.table_id            = low_beat_q.table_id;
      entry.fmt                 = ion_fmt_e'(low_beat_q.fmt);
      entry.offsets_addr        = raw_offsets;
      entry.index_addr          = raw_index;
      entry.weight_addr         = raw_weight;
      entry.out_addr            = raw_out;
      entry.out_stride          = raw_out_stride;
      entry.cookie              = desc_r_i.data[128+:32];
      if (!desc_bad) begin
        entry.mode        = ion_mode_e'(raw_mode);
        entry.num_bags    = low_beat_q.num_bags;
        entry.num_indices = desc_r_i.data[96+:32];
      end
    end
  end

  // Halt the ring on a read error
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_halt
    assign desc_err_o[ring] = desc_done && desc_err && (info.ring == RingWidth'(ring));
  end

  // Descriptor queue
  ion_fifo #(
      .data_t(ion_job_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_done),
      .in_ready (queue_ready),
      .in_data  (entry),
      .out_valid(head_valid_o),
      .out_ready(head_ready_i),
      .out_data (head_o),
      .count    (queue_count)
  );

  // Assertions
  if ((QueueDepth & (QueueDepth - 1)) != 0 || QueueDepth < 2) begin : gen_depth_check
    $error("ion_ctrl_fetch: the descriptor queue depth must be a power of two");
  end

`ifndef SYNTHESIS
  // Each ring's limit is that of its full posted count, ring room and page room
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_limit_check
    logic   [   SeqWidth-1:0] posted;
    room_t                    ring_room;
    logic   [PageDescWidth:0] page_room;
    count_t                   limit;

    assign posted = ring_prod_i[ring] - cons_q[ring];
    assign ring_room = {1'b0, gen_ring_limit[ring].free} + RoomWidth'(1);
    assign page_room = (PageDescWidth + 1)'(2 ** PageDescWidth)
        - (PageDescWidth + 1)'(gen_ring_limit[ring].page_slot);
    assign limit = least(
        least(clip(RoomWidth'(posted)), clip(ring_room)), clip(RoomWidth'(page_room))
    );

    ion_ctrl_fetch_limit :
    assert property (@(posedge clk) disable iff (!rst_n) ring_limit[ring] == limit)
    else $error("ion_ctrl_fetch: ring %0d limit %0d, expected %0d", ring, ring_limit[ring], limit);
  end

  for (genvar ring = 0; ring < Rings; ring++) begin : gen_cons_next_check
    ion_ctrl_fetch_cons_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      cons_next_q[ring] == cons_q[ring][SeqWidth-1:DepthBits] + seq_upper_t'(1))
    else $error("ion_ctrl_fetch: ring %0d's next upper consumer index out of step", ring);
  end

  ion_ctrl_fetch_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_ar_valid_o |-> 32'(desc_ar_o.addr[PageLow-1:0]) + (32'(desc_ar_o.len) + 1) * BeatBytes
        <= 2 ** PageLow)
  else $error("ion_ctrl_fetch: descriptor read crosses a 4 KB page");

  ion_ctrl_fetch_ring_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_ar_valid_o |-> RoomWidth'(count_q) <= ring_room_q)
  else $error("ion_ctrl_fetch: descriptor read runs past the ring's end");

  ion_ctrl_fetch_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_ar_valid_o && !desc_ar_ready_i |=> desc_ar_valid_o && $stable(
      desc_ar_o
  ))
  else $error("ion_ctrl_fetch: AR changed before it was taken");

  ion_ctrl_fetch_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_ar_valid_o |-> count_q != '0 && desc_ar_o.addr[DescLow-1:0] == '0)
  else $error("ion_ctrl_fetch: descriptor read of no descriptor or unaligned");

  ion_ctrl_fetch_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserved_q <= count_t'(QueueDepth) && 32'(queue_count) + 32'(info_count) <= 32'(reserved_q))
  else $error("ion_ctrl_fetch: descriptor queue reservation exceeded");

  ion_ctrl_fetch_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_done |-> queue_ready)
  else $error("ion_ctrl_fetch: descriptor queue overflow");

  ion_ctrl_fetch_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_ready)
  else $error("ion_ctrl_fetch: read list overflow");

  ion_ctrl_fetch_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_r_valid_i |-> info_valid && desc_r_i.id == DescId)
  else $error("ion_ctrl_fetch: descriptor beat without a read");

  ion_ctrl_fetch_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) desc_r_valid_i |-> desc_r_i.last == info_pop)
  else $error("ion_ctrl_fetch: last beat does not end the read");

  // Shadow state, for checks only
  logic [SeqWidth-1:0] expect_seq_q  [Rings];
  logic [ RingWidth:0] turns_waited_q[Rings];
  logic                pick_taken;

  assign pick_taken = (state_q == StPick) && pick_found && (free_entries != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        expect_seq_q[ring]   <= '0;
        turns_waited_q[ring] <= '0;
      end
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (ring_reset_i[ring]) begin
          expect_seq_q[ring] <= '0;
        end else if (desc_done && (info.ring == RingWidth'(ring))) begin
          expect_seq_q[ring] <= entry.seq + SeqWidth'(1);
        end
        if (!eligible[ring] || (pick_taken && (pick_ring == RingWidth'(ring)))) begin
          turns_waited_q[ring] <= '0;
        end else if (pick_taken) begin
          turns_waited_q[ring] <= turns_waited_q[ring] + (RingWidth + 1)'(1);
        end
      end
    end
  end

  // Descriptors enter the queue once each, in ring order
  ion_ctrl_fetch_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_done |-> entry.seq == expect_seq_q[info.ring])
  else $error("ion_ctrl_fetch: ring %0d descriptor %0d out of order", info.ring, entry.seq);

  // An eligible ring is picked before any other ring is picked twice
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_turn_check
    ion_ctrl_fetch_turn_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(turns_waited_q[ring]) < Rings)
    else $error("ion_ctrl_fetch: ring %0d passed over for %0d turns", ring, turns_waited_q[ring]);
  end

  // The pick names exactly one eligible ring whenever one is eligible
  ion_ctrl_fetch_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pick_one != '0) == pick_found) && ((pick_one & (pick_one - Rings'(1))) == '0) &&
        (!pick_found || (eligible[pick_ring] && pick_one[pick_ring])))
  else $error("ion_ctrl_fetch: pick of %b from eligible rings %b", pick_one, eligible);

  // A ring that may fetch is picked as soon as the queue has room
  ion_ctrl_fetch_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == StPick) && (eligible != '0) && (free_entries != '0) |-> pick_taken)
  else $error("ion_ctrl_fetch: no ring picked while ring fetches are due");

  // A turn that starts with queue room reads at once
  ion_ctrl_fetch_turn_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == StSetup) && turn_ok && (free_entries != '0) |->
        ##2 desc_ar_valid_o && (ring_q == $past(
      ring_q, 2
  )))
  else $error("ion_ctrl_fetch: turn of ring %0d started without a read", ring_q);

  ion_ctrl_fetch_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ring_reset_i & ~ring_busy_o) == ring_reset_i)
  else $error("ion_ctrl_fetch: ring reset while the ring is fetching");
`endif

endmodule
