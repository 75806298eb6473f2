// Offsets check and row walk

module ion_stream_walk
  import ion_pkg::*;
  import ion_stream_pkg::*;
#(
    parameter int unsigned MaxRows = MaxBagRows,
    parameter bit          Quant   = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             job_valid_i,
    // The walk does not read the beat counts of a job
    /* verilator lint_off UNUSEDSIGNAL */
    input  ion_stream_job_t                  job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             job_done_o,
    input  logic             [ NumRings-1:0] ring_abort_i,
    input  logic             [NumArrays-1:0] head_valid_i,
    input  ion_meta_beat_t                   head_i      [NumArrays],
    output logic             [NumArrays-1:0] pop_o,
    output logic                             item_valid_o,
    input  logic                             item_ready_i,
    output ion_stream_item_t                 item_o
);

  typedef logic [WordSlotWidth-1:0] word_slot_t;
  typedef logic [WeightSlotWidth-1:0] weight_slot_t;
  typedef logic [WeightSlotWidth:0] step_t;
  typedef logic [$clog2(BagQueueDepth)-1:0] bag_ptr_t;
  typedef logic [$clog2(BagQueueDepth+1)-1:0] bag_count_t;

  typedef enum logic [1:0] {
    CheckIdle,
    CheckBase,
    CheckBags,
    CheckStop
  } check_state_e;

  typedef enum logic [2:0] {
    WalkLoad,
    WalkStart,
    WalkBag,
    WalkRows,
    WalkSkip,
    WalkBagEnd,
    WalkJobEnd
  } walk_state_e;

  localparam ion_status_t StatusAborted = '{aborted: 1'b1, default: '0};
  localparam ion_status_t StatusMetaErr = '{meta_read_err: 1'b1, default: '0};
  localparam ion_status_t StatusBadOffsets = '{bad_offsets: 1'b1, default: '0};
  localparam ion_status_t StatusTooLong = '{bag_too_long: 1'b1, default: '0};

  // Spans of the next offset check
  // A span is a signed sum, wide enough for a 33-bit limit less an offset.
  localparam int unsigned SpanWidth = 34;
  localparam int unsigned PrefixLevels = $clog2(SpanWidth);
  localparam int unsigned SpanBagHeld = 0;
  localparam int unsigned SpanBagTaken = 1;
  localparam int unsigned SpanEndHeld = 2;
  localparam int unsigned SpanEndTaken = 3;
  localparam int unsigned SpanLongHeld = 4;
  localparam int unsigned SpanLongTaken = 5;
  localparam int unsigned NumSpans = 6;

  typedef logic [SpanWidth-1:0] span_t;

  // Current job
  logic          [     JobWidth-1:0] job_slot;
  logic          [    RingWidth-1:0] job_ring;
  ion_status_t                       job_status;
  logic                              job_no_read;
  ion_mode_e                         job_mode;
  logic                              job_weighted;
  logic          [             31:0] job_num_indices;
  logic          [             16:0] job_high_next;
  logic          [             31:0] job_last_bag;
  logic          [    AddrWidth-1:0] job_tbl_base;
  logic          [             31:0] job_tbl_rows;
  logic          [             19:0] job_tbl_stride;
  logic          [              4:0] job_row_beats;
  logic                              job_q8;
  logic          [     NumRings-1:0] abort_seen;
  logic                              abort_now;

  // Offsets check
  check_state_e                      check_state;
  logic          [             31:0] check_bag;
  word_slot_t                        offsets_slot;
  logic                              check_read;
  logic          [             31:0] head_offset;
  logic                              read_valid;
  logic                              read_base;
  logic                              read_err;
  logic          [             31:0] read_value;
  logic          [             31:0] read_rows;
  logic                              read_below;
  logic                              read_empty;
  logic                              read_past_end;
  logic                              read_too_long;
  logic                              take_offset;
  logic                              take_base;
  span_t                             span_first      [     NumSpans];
  span_t                             span_second     [     NumSpans];
  logic          [     NumSpans-1:0] span_carry_in;
  logic          [     NumSpans-1:0] span_negative;
  // Only the sign of a limit span is read
  /* verilator lint_off UNUSEDSIGNAL */
  span_t                             span_sum        [     NumSpans];
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [             31:0] prev_offset;
  logic          [             32:0] prev_limit;
  logic          [             32:0] end_limit;
  logic                              desc_push;
  ion_bag_desc_t                     desc_in;

  // Bag queue
  ion_bag_desc_t                     bag_queue       [BagQueueDepth];
  bag_ptr_t                          bag_write;
  bag_ptr_t                          bag_read;
  bag_count_t                        bag_count;
  logic                              bag_valid;
  ion_bag_desc_t                     bag_head;
  logic                              bag_take;

  // Row walk
  walk_state_e                       walk_state;
  walk_state_e                       walk_next;
  logic          [             31:0] bag;
  logic          [RowCountWidth-1:0] row;
  logic          [             31:0] rows_left;
  word_slot_t                        index_slot;
  weight_slot_t                      weight_slot;
  ion_status_t                       stop_status;
  ion_status_t                       bag_status;
  logic                              heads_ready;
  logic                              heads_err;
  logic          [             31:0] head_index;
  logic          [             15:0] head_weight;
  step_t                             skip_room;
  step_t                             skip_step;
  logic          [             31:0] skip_rows_left;
  logic          [             31:0] rows_consumed;
  logic                              consume;
  step_t                             consume_count;
  logic                              emit;
  logic                              fire;
  logic                              done;
  ion_status_t                       stop_next;
  logic                              set_stop;

  // Sample the abort levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen <= '0;
    end else begin
      abort_seen <= ring_abort_i;
    end
  end

  assign abort_now = abort_seen[job_ring];

  // Load the job at the head of the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot        <= '0;
      job_ring        <= '0;
      job_status      <= '0;
      job_no_read     <= 1'b0;
      job_mode        <= ModeSum;
      job_weighted    <= 1'b0;
      job_num_indices <= '0;
      job_high_next   <= '0;
      job_last_bag    <= '0;
      job_tbl_base    <= '0;
      job_tbl_rows    <= '0;
      job_tbl_stride  <= '0;
      job_row_beats   <= '0;
    end else if ((walk_state == WalkLoad) && job_valid_i) begin
      job_slot        <= job_i.slot;
      job_ring        <= job_i.ring;
      job_status      <= job_i.status;
      job_no_read     <= job_i.no_read;
      job_mode        <= job_i.mode;
      job_weighted    <= (job_i.mode == ModeWeighted);
      job_num_indices <= job_i.num_indices;
      job_high_next   <= {1'b0, job_i.num_indices[31:16]} + 17'd1;
      job_last_bag    <= job_i.num_bags - 32'd1;
      job_tbl_base    <= job_i.tbl_base;
      job_tbl_rows    <= job_i.tbl_rows;
      job_tbl_stride  <= job_i.tbl_stride;
      job_row_beats   <= job_i.row_beats;
    end
  end

  // Load the row format where the build has Q8 tables
  if (Quant) begin : gen_q8_job
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q8 <= 1'b0;
      end else if ((walk_state == WalkLoad) && job_valid_i) begin
        job_q8 <= job_i.tbl_q8;
      end
    end
  end else begin : gen_bf16_job
    assign job_q8 = 1'b0;
  end

  // Read one offset per cycle while the bag queue has room
  assign check_read = ((check_state == CheckBase) || (check_state == CheckBags)) &&
      head_valid_i[ArrayOffsets] &&
      ((bag_count + bag_count_t'(read_valid)) < bag_count_t'(BagQueueDepth));

  assign head_offset = head_i[ArrayOffsets].data[offsets_slot*32+:32];

  // Check the offset being read one cycle ahead
  // The flags of the bag that it ends are registered with it, against the
  // previous offset and limits of the next cycle, so that the check's state and
  // valid flag read only registers. Each flag is taken both against the held
  // registers and against the offset taken in this cycle, and is picked late.
  assign take_offset = read_valid && !read_err;
  assign take_base = take_offset && read_base;

  // Set the operands of each span
  // A span is first + second - offset - 1 + carry in. A bag span's complement
  // is the bag length and its sign clears where the offset decreased. A limit
  // span is negative past its limit, so that a limit taken in this cycle is
  // compared without being formed first.
  assign span_first[SpanBagHeld] = span_t'(prev_offset);
  assign span_second[SpanBagHeld] = '0;
  assign span_carry_in[SpanBagHeld] = 1'b0;
  assign span_first[SpanBagTaken] = span_t'(read_value);
  assign span_second[SpanBagTaken] = '0;
  assign span_carry_in[SpanBagTaken] = 1'b0;
  assign span_first[SpanEndHeld] = span_t'(end_limit);
  assign span_second[SpanEndHeld] = '0;
  assign span_carry_in[SpanEndHeld] = 1'b1;
  assign span_first[SpanEndTaken] = span_t'(read_value);
  assign span_second[SpanEndTaken] = span_t'(job_num_indices);
  assign span_carry_in[SpanEndTaken] = 1'b1;
  assign span_first[SpanLongHeld] = span_t'(prev_limit);
  assign span_second[SpanLongHeld] = '0;
  assign span_carry_in[SpanLongHeld] = 1'b1;
  assign span_first[SpanLongTaken] = span_t'(read_value);
  assign span_second[SpanLongTaken] = span_t'(MaxRows);
  assign span_carry_in[SpanLongTaken] = 1'b1;

  for (genvar span = 0; span < NumSpans; span++) begin : gen_span
    span_t first;
    span_t second;
    span_t offset_inverse;
    span_t partial_sum;
    span_t majority;
    span_t partial_carry;
    span_t generate_level [PrefixLevels+1];
    span_t propagate_level[  PrefixLevels];

    // Reduce the three operands to two
    assign first = span_first[span];
    assign second = span_second[span];
    assign offset_inverse = ~span_t'(head_offset);
    assign partial_sum = first ^ second ^ offset_inverse;
    assign majority = (first & second) | (first & offset_inverse) | (second & offset_inverse);
    assign partial_carry = (majority << 1) | span_t'(span_carry_in[span]);

    // Add the two words with a parallel prefix carry
    // Synthesis builds a plain add as a ripple chain, which the late offset
    // word cannot cross within the cycle.
    assign generate_level[0] = partial_sum & partial_carry;
    assign propagate_level[0] = partial_sum ^ partial_carry;

    for (genvar level = 0; level < PrefixLevels; level++) begin : gen_level
      assign generate_level[level+1] = generate_level[level] |
          (propagate_level[level] & (generate_level[level] << (2 ** level)));
      if (level + 1 < PrefixLevels) begin : gen_propagate
        assign propagate_level[level+1] = propagate_level[level] &
            (propagate_level[level] << (2 ** level));
      end
    end

    assign span_sum[span] = propagate_level[0] ^ (generate_level[PrefixLevels] << 1);
    assign span_negative[span] = span_sum[span][SpanWidth-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state   <= CheckIdle;
      check_bag     <= '0;
      offsets_slot  <= '0;
      read_valid    <= 1'b0;
      read_base     <= 1'b0;
      read_err      <= 1'b0;
      read_value    <= '0;
      read_rows     <= '0;
      read_below    <= 1'b0;
      read_empty    <= 1'b0;
      read_past_end <= 1'b0;
      read_too_long <= 1'b0;
    end else if (done) begin
      check_state <= CheckIdle;
      read_valid  <= 1'b0;
    end else if ((walk_state == WalkLoad) && job_valid_i) begin
      check_state  <= job_i.no_read ? CheckIdle : CheckBase;
      check_bag    <= '0;
      offsets_slot <= job_i.offsets_addr[BeatShift-1:2];
      read_valid   <= 1'b0;
    end else begin
      // Take the offset read and the flags of the bag that it ends
      // Its registers load even where the check stops in the same cycle,
      // because nothing reads them once the check has stopped.
      if (check_read) begin
        read_base  <= (check_state == CheckBase);
        read_err   <= head_i[ArrayOffsets].err;
        read_value <= head_offset;
        if (take_offset) begin
          read_rows     <= ~span_sum[SpanBagTaken][31:0];
          read_below    <= !span_negative[SpanBagTaken];
          read_empty    <= (head_offset == read_value);
          read_too_long <= span_negative[SpanLongTaken];
        end else begin
          read_rows     <= ~span_sum[SpanBagHeld][31:0];
          read_below    <= !span_negative[SpanBagHeld];
          read_empty    <= (head_offset == prev_offset);
          read_too_long <= span_negative[SpanLongHeld];
        end
        read_past_end <= take_base ? span_negative[SpanEndTaken] : span_negative[SpanEndHeld];
        if (!head_i[ArrayOffsets].err) begin
          offsets_slot <= offsets_slot + word_slot_t'(1);
          if (check_state == CheckBags) begin
            check_bag <= check_bag + 32'd1;
          end
        end
      end

      // Stop at the first bad offset, and drop the offset read behind it
      if (desc_push && (desc_in.kind inside {BagBad, BagReadErr})) begin
        check_state <= CheckStop;
        read_valid  <= 1'b0;
      end else begin
        read_valid <= check_read;
        if (check_read) begin
          if (head_i[ArrayOffsets].err) begin
            check_state <= CheckStop;
          end else if (check_state != CheckBags) begin
            check_state <= CheckBags;
          end else if (check_bag == job_last_bag) begin
            check_state <= CheckStop;
          end
        end
      end
    end
  end

  // Queue the bag that ends at this offset
  always_comb begin
    desc_push = read_valid && (read_err || !read_base);
    desc_in.rows = read_rows;
    desc_in.empty = read_empty;
    if (read_err) begin
      desc_in.kind = BagReadErr;
    end else if (read_below || read_past_end) begin
      desc_in.kind = BagBad;
    end else if (read_too_long) begin
      desc_in.kind = BagTooLong;
    end else begin
      desc_in.kind = BagNormal;
    end
  end

  // Keep the previous offset and the limits that it sets
  // The end limit is added in two halves, the upper one for both carries from
  // the index count and its successor. Its parts are kept nets, so that
  // synthesis runs no carry across the whole width.
  (* keep *)
  logic [32:0] end_sum;
  (* keep *)
  logic [16:0] end_low;
  (* keep *)
  logic [16:0] end_high;
  (* keep *)
  logic [16:0] end_high_carry;

  assign end_low        = {1'b0, read_value[15:0]} + {1'b0, job_num_indices[15:0]};
  assign end_high       = {1'b0, read_value[31:16]} + {1'b0, job_num_indices[31:16]};
  assign end_high_carry = {1'b0, read_value[31:16]} + job_high_next;
  assign end_sum        = {end_low[16] ? end_high_carry : end_high, end_low[15:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_offset <= '0;
      prev_limit  <= '0;
      end_limit   <= '0;
    end else if (take_offset) begin
      prev_offset <= read_value;
      prev_limit  <= {1'b0, read_value} + 33'(MaxRows);
      if (read_base) begin
        end_limit <= end_sum;
      end
    end
  end

  // Bag queue, cleared at every job end
  // Each bag carries an empty flag beside its length, so that an empty bag's
  // end token is decided without a compare of the length behind the queue's
  // read select.
  assign bag_valid = (bag_count != '0);
  assign bag_head  = bag_queue[bag_read];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_write <= '0;
      bag_read  <= '0;
      bag_count <= '0;
    end else if (done) begin
      bag_write <= '0;
      bag_read  <= '0;
      bag_count <= '0;
    end else begin
      if (desc_push) begin
        bag_write <= bag_write + bag_ptr_t'(1);
      end
      if (bag_take) begin
        bag_read <= bag_read + bag_ptr_t'(1);
      end
      bag_count <= bag_count + bag_count_t'(desc_push) - bag_count_t'(bag_take);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push && !done) begin
      bag_queue[bag_write] <= desc_in;
    end
  end

  // Select the entries of the current row
  assign heads_ready = head_valid_i[ArrayIndex] && (!job_weighted || head_valid_i[ArrayWeight]);
  assign heads_err   = head_i[ArrayIndex].err || (job_weighted && head_i[ArrayWeight].err);
  assign head_index  = head_i[ArrayIndex].data[index_slot*32+:32];
  assign head_weight = job_weighted ? head_i[ArrayWeight].data[weight_slot*16+:16] : Bf16One;

  // Skip up to the end of the nearer head beat
  always_comb begin
    skip_room = step_t'(WordsPerBeat) - step_t'(index_slot);
    if (job_weighted && ((step_t'(WeightsPerBeat) - step_t'(weight_slot)) < skip_room)) begin
      skip_room = step_t'(WeightsPerBeat) - step_t'(weight_slot);
    end
    skip_step = (rows_left < 32'(skip_room)) ? step_t'(rows_left) : skip_room;
  end

  // Count the rows left after this step
  // A skip's remainder is formed beside its clamp to the bag rather than
  // from the clamped step, which keeps the clamp off the subtraction.
  assign skip_rows_left = (rows_left > 32'(skip_room)) ? (rows_left - 32'(skip_room)) : '0;
  assign rows_consumed  = (walk_state == WalkSkip) ? skip_rows_left : (rows_left - 32'd1);

  // Choose this cycle's step
  always_comb begin
    walk_next         = walk_state;
    emit              = 1'b0;
    consume           = 1'b0;
    consume_count     = step_t'(1);
    bag_take          = 1'b0;
    done              = 1'b0;
    set_stop          = 1'b0;
    stop_next         = '0;

    item_o            = '0;
    item_o.kind       = TokRow;
    item_o.job        = job_slot;
    item_o.mode       = job_mode;
    item_o.q8         = job_q8;
    item_o.row_beats  = job_row_beats;
    item_o.bag        = bag;
    item_o.index      = head_index;
    item_o.tbl_rows   = job_tbl_rows;
    item_o.tbl_stride = job_tbl_stride;
    item_o.tbl_base   = job_tbl_base;

    unique case (walk_state)
      WalkLoad: begin
        if (job_valid_i) begin
          walk_next = WalkStart;
        end
      end

      WalkStart: begin
        if (job_no_read || abort_now) begin
          emit          = 1'b1;
          item_o.kind   = TokJobEnd;
          item_o.bag    = '0;
          item_o.status = job_no_read ? job_status : StatusAborted;
          done          = item_ready_i;
        end else begin
          walk_next = WalkBag;
        end
      end

      WalkBag: begin
        if (abort_now) begin
          emit          = 1'b1;
          item_o.kind   = TokJobEnd;
          item_o.bag    = '0;
          item_o.status = StatusAborted;
          done          = item_ready_i;
        end else if (bag_valid) begin
          unique case (bag_head.kind)
            BagReadErr, BagBad: begin
              emit          = 1'b1;
              item_o.kind   = TokJobEnd;
              item_o.bag    = '0;
              item_o.status = (bag_head.kind == BagBad) ? StatusBadOffsets : StatusMetaErr;
              done          = item_ready_i;
            end
            BagTooLong: begin
              bag_take  = 1'b1;
              walk_next = WalkSkip;
            end
            BagNormal: begin
              if (bag_head.empty) begin
                emit        = 1'b1;
                item_o.kind = TokBagEnd;
                bag_take    = item_ready_i;
                if (item_ready_i && (bag == job_last_bag)) begin
                  walk_next = WalkJobEnd;
                end
              end else begin
                bag_take  = 1'b1;
                walk_next = WalkRows;
              end
            end
          endcase
        end
      end

      WalkRows, WalkSkip: begin
        if (abort_now || (heads_ready && heads_err)) begin
          // Discard the bag in progress, then end the job
          emit           = 1'b1;
          item_o.kind    = TokBagEnd;
          item_o.discard = 1'b1;
          set_stop       = item_ready_i;
          stop_next      = abort_now ? StatusAborted : StatusMetaErr;
          if (item_ready_i) begin
            walk_next = WalkJobEnd;
          end
        end else if (heads_ready && (walk_state == WalkRows)) begin
          emit           = 1'b1;
          item_o.partial = row[PartialWidth-1:0];
          item_o.first   = (row < RowCountWidth'(Partials));
          item_o.weight  = head_weight;
          consume        = item_ready_i;
          if (item_ready_i && (rows_left == 32'd1)) begin
            walk_next = WalkBagEnd;
          end
        end else if (heads_ready) begin
          consume       = 1'b1;
          consume_count = skip_step;
          if (rows_left == 32'(skip_step)) begin
            walk_next = WalkBagEnd;
          end
        end
      end

      WalkBagEnd: begin
        emit          = 1'b1;
        item_o.kind   = TokBagEnd;
        item_o.status = bag_status;
        if (item_ready_i) begin
          walk_next = (bag == job_last_bag) ? WalkJobEnd : WalkBag;
        end
      end

      WalkJobEnd: begin
        emit          = 1'b1;
        item_o.kind   = TokJobEnd;
        item_o.bag    = '0;
        item_o.status = job_status | stop_status;
        done          = item_ready_i;
      end

      default: begin
        walk_next = WalkLoad;
      end
    endcase

    if (done) begin
      walk_next = WalkLoad;
    end
  end

  assign item_valid_o = emit;
  assign fire         = emit && item_ready_i;
  assign job_done_o   = done;

  // Pop a head beat once its last entry is used
  always_comb begin
    pop_o = '0;
    pop_o[ArrayOffsets] = check_read && !head_i[ArrayOffsets].err &&
        (offsets_slot == word_slot_t'(WordsPerBeat - 1));
    pop_o[ArrayIndex] = consume && ((step_t'(index_slot) + consume_count) >= step_t'(WordsPerBeat));
    pop_o[ArrayWeight] = consume && job_weighted &&
        ((step_t'(weight_slot) + consume_count) >= step_t'(WeightsPerBeat));
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state  <= WalkLoad;
      bag         <= '0;
      row         <= '0;
      rows_left   <= '0;
      index_slot  <= '0;
      weight_slot <= '0;
      stop_status <= '0;
      bag_status  <= '0;
    end else begin
      walk_state <= walk_next;

      if ((walk_state == WalkLoad) && job_valid_i) begin
        bag         <= '0;
        index_slot  <= job_i.index_addr[BeatShift-1:2];
        weight_slot <= job_i.weight_addr[BeatShift-1:1];
        stop_status <= '0;
        bag_status  <= '0;
      end

      // Start a bag
      if (bag_take) begin
        rows_left <= bag_head.rows;
        row       <= '0;
        if (bag_head.kind == BagTooLong) begin
          bag_status <= StatusTooLong;
        end
      end

      // Use entries
      if (consume) begin
        index_slot  <= index_slot + word_slot_t'(consume_count);
        weight_slot <= weight_slot + weight_slot_t'(consume_count);
        rows_left   <= rows_consumed;
        row         <= row + RowCountWidth'(1);
      end

      // Close a bag
      if (fire && (item_o.kind == TokBagEnd)) begin
        bag_status <= '0;
        bag        <= bag + 32'd1;
      end

      if (set_stop) begin
        stop_status <= stop_next;
      end
    end
  end

  // Assertions
  ion_stream_walk_bag_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> (read_rows == (read_value - prev_offset)) &&
        (read_below == (read_value < prev_offset)) && (read_empty == (read_value == prev_offset)))
  else $error("ion_stream_walk: bag length or its flags disagree with the previous offset");

  ion_stream_walk_limit_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> (read_past_end == ({1'b0, read_value} > end_limit)) &&
        (read_too_long == ({1'b0, read_value} > prev_limit)))
  else $error("ion_stream_walk: limit flags disagree with the limits of the previous offset");

  ion_stream_walk_bag_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bag_count <= bag_count_t'(BagQueueDepth))
  else $error("ion_stream_walk: bag queue overflow");

  ion_stream_walk_bag_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_push && !done |-> (bag_count < bag_count_t'(BagQueueDepth)) || bag_take)
  else $error("ion_stream_walk: bag pushed into a full queue");

  ion_stream_walk_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bag_take |-> bag_valid)
  else $error("ion_stream_walk: bag taken from an empty queue");

  ion_stream_walk_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && (item_o.kind == TokRow) |-> (32'(row) < MaxRows))
  else $error("ion_stream_walk: bag issued more rows than allowed");

  ion_stream_walk_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    consume |-> (consume_count != '0) && (consume_count <= step_t'(WordsPerBeat)) &&
        (32'(consume_count) <= rows_left))
  else $error("ion_stream_walk: step used entries past its bag");

  ion_stream_walk_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    bag_valid |-> bag_head.empty == (bag_head.rows == '0))
  else $error("ion_stream_walk: empty flag disagrees with the bag length");

  ion_stream_walk_rows_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    consume |-> (rows_consumed + 32'(consume_count)) == rows_left)
  else $error("ion_stream_walk: rows left out of step with the entries used");

endmodule
