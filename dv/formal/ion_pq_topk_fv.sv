// PQ top-k unit proof

module ion_pq_topk_fv
  import ion_pq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  scored_valid,
    input pq_scored_t            scored,
    input logic                  end_valid,
    input pq_end_t               end_tok,
    input logic                  result_ready,
    input logic                  done_ready,
    input logic [OrderWidth-1:0] watch_pick,
    input logic                  choose,
    input logic                  free_head_valid,
    input logic [OrderWidth-1:0] free_head_order,
    input logic                  free_head_payload,
    input logic                  free_worst_valid,
    input logic [OrderWidth-1:0] free_worst_order
);

  // Reduced queues
  function automatic ion_pq_cfg_t reduced();
    ion_pq_cfg_t cfg;
    cfg             = IonPqCfg;
    cfg.queue_depth = 2;
    return cfg;
  endfunction

  localparam ion_pq_cfg_t Cfg = reduced();
  localparam int unsigned Depth = Cfg.queue_depth;
  localparam int unsigned Jobs = Cfg.slots;
  localparam int unsigned Cells = Cfg.list_cells;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned AheadWidth = $clog2(Depth);

  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [KWidth-1:0] count_t;
  typedef logic [CreditWidth-1:0] credit_t;

  localparam count_t AllCells = count_t'(Cells);

  logic       [ItemSlots-1:0][1:0] credit_return;
  logic                            result_valid;
  pq_result_t                      result;
  logic                            done_valid;
  pq_done_t                        done;
  logic                            inserted;

  ion_pq_topk #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .scored_valid (scored_valid),
      .scored       (scored),
      .end_valid    (end_valid),
      .end_tok      (end_tok),
      .credit_return(credit_return),
      .result_valid (result_valid),
      .result_ready (result_ready),
      .result       (result),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done         (done),
      .inserted     (inserted)
  );

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Pick the watched order key during reset and hold it
  order_t watch_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch_pick;
    end
  end

  // Live item slots of each shape
  function automatic logic [ItemSlots-1:0] live_slots(input pq_sub_e sub);
    case (sub)
      Sub8:    return 4'b1111;
      Sub16:   return 4'b0011;
      default: return 4'b0001;
    endcase
  endfunction

  // Scanner and reader side
  // Jobs come in slot order, one beat or end token a cycle. A job's slot is
  // reused only after its done was taken, every beat and token of a job
  // carries the job's k, and a beat needs a reader credit for every live
  // item slot. Order keys are distinct within a job, which the proof needs
  // for the watched key only.
  logic [SlotWidth-1:0]              job_slot_q;
  logic [     Jobs-1:0]              ended_q;
  logic [     Jobs-1:0]              open_q;
  logic [     Jobs-1:0]              seen_q;
  logic [     Jobs-1:0][ KWidth-1:0] job_k_q;
  credit_t [ItemSlots-1:0]           reader_credits_q;
  logic [ItemSlots-1:0]              key_match;
  logic                              done_fire;
  logic                              result_fire;

  assign done_fire   = done_valid && done_ready;
  assign result_fire = result_valid && result_ready;

  for (genvar item = 0; item < ItemSlots; item++) begin : gen_key_match
    assign key_match[item] = scored.valid[item]
        && {scored.cand[item].seg, scored.cand[item].pos} == watch_q[KeyWidth-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot_q       <= '0;
      ended_q          <= '0;
      open_q           <= '0;
      seen_q           <= '0;
      job_k_q          <= '0;
      reader_credits_q <= {ItemSlots{credit_t'(Depth)}};
    end else begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        reader_credits_q[queue] <= reader_credits_q[queue]
            - credit_t'(scored_valid && scored.live[queue]) + credit_t'(credit_return[queue]);
      end
      if (scored_valid) begin
        open_q[job_slot_q]  <= 1'b1;
        job_k_q[job_slot_q] <= scored.shape.k;
        if (key_match != '0) begin
          seen_q[job_slot_q] <= 1'b1;
        end
      end
      if (end_valid) begin
        job_slot_q          <= job_slot_q + SlotWidth'(1);
        open_q[job_slot_q]  <= 1'b0;
        seen_q[job_slot_q]  <= 1'b0;
        job_k_q[job_slot_q] <= end_tok.shape.k;
      end
      if (done_fire) begin
        ended_q[done.slot] <= 1'b0;
      end
      if (end_valid) begin
        ended_q[job_slot_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(scored_valid && end_valid));
      if (scored_valid) begin
        assume (scored.slot == job_slot_q && !ended_q[job_slot_q]);
        assume (scored.shape.sub != pq_sub_e'(2'd3));
        assume (scored.live == live_slots(scored.shape.sub));
        assume ((scored.valid & ~scored.live) == '0);
        assume (scored.shape.k != '0 && 32'(scored.shape.k) <= Cells);
        if (open_q[job_slot_q]) begin
          assume (scored.shape.k == job_k_q[job_slot_q]);
        end
        for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
          if (scored.live[queue]) begin
            assume (reader_credits_q[queue] != '0);
          end
        end
        assume ((key_match & (key_match - 1'b1)) == '0 && (key_match == '0 || !seen_q[job_slot_q]));
      end
      if (end_valid) begin
        assume (end_tok.slot == job_slot_q && !ended_q[job_slot_q]);
        if (open_q[job_slot_q]) begin
          assume (end_tok.shape.k == job_k_q[job_slot_q]);
        end
        if (end_tok.status == '0) begin
          assume (end_tok.shape.k != '0 && 32'(end_tok.shape.k) <= Cells);
        end
      end
    end
  end

  // Follow the list's inputs as its own proof does
  // The counts saturate at the cell count, as the unit's own count does.
  logic       list_clear;
  logic       list_shift;
  logic       list_in_valid;
  order_t     list_in_order;
  count_t     list_k;
  count_t     list_inserted_q;
  count_t     list_better_q;
  count_t     list_drained_q;
  count_t     list_quiet_q;
  logic       list_watch_in_q;
  logic [1:0] list_steady_q;
  count_t     list_k_q;
  count_t     list_job_count;

  assign list_clear     = u_dut.list_clear;
  assign list_shift     = u_dut.list_shift;
  assign list_in_valid  = u_dut.ins_valid_q;
  assign list_in_order  = u_dut.ins_order_q;
  assign list_k         = u_dut.list_k_q;
  assign list_job_count = (list_inserted_q < list_k) ? list_inserted_q : list_k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_inserted_q <= '0;
      list_better_q   <= '0;
      list_drained_q  <= '0;
      list_quiet_q    <= AllCells;
      list_watch_in_q <= 1'b0;
      list_steady_q   <= '0;
      list_k_q        <= AllCells;
    end else begin
      list_k_q <= list_k;
      if (list_in_valid) begin
        list_quiet_q <= count_t'(1);
      end else if (list_quiet_q != AllCells) begin
        list_quiet_q <= list_quiet_q + count_t'(1);
      end
      if (list_clear) begin
        list_steady_q <= '0;
      end else if (list_steady_q != 2'd2) begin
        list_steady_q <= list_steady_q + 2'd1;
      end
      if (list_clear) begin
        list_inserted_q <= '0;
        list_better_q   <= '0;
        list_drained_q  <= '0;
        list_watch_in_q <= 1'b0;
      end else begin
        if (list_in_valid && list_inserted_q != AllCells) begin
          list_inserted_q <= list_inserted_q + count_t'(1);
        end
        if (list_in_valid && list_in_order < watch_q && list_better_q != AllCells) begin
          list_better_q <= list_better_q + count_t'(1);
        end
        if (list_in_valid && list_in_order == watch_q) begin
          list_watch_in_q <= 1'b1;
        end
        if (list_shift) begin
          list_drained_q <= list_drained_q + count_t'(1);
        end
      end
    end
  end

  // Follow one candidate, chosen by the solver among those with the
  // watched order key, from the filter to the list
  logic                     watch_chosen_q;
  logic                     watch_active_q;
  logic [    SlotWidth-1:0] watch_slot_q;
  logic [ItemSlotWidth-1:0] watch_queue_q;
  logic                     watch_queued_q;
  logic                     watch_popped_q;
  logic [   AheadWidth-1:0] watch_ahead_q;
  logic [    ItemSlots-1:0] filter_watch;
  logic                     watch_start;
  logic [ItemSlotWidth-1:0] watch_start_queue;
  logic                     watch_pop;
  logic                     watch_leave;
  logic                     watch_end;

  always_comb begin
    watch_start_queue = '0;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      filter_watch[queue] = u_dut.u_filter.valid_q[queue]
          && u_dut.u_filter.order_q[queue] == watch_q;
      if (filter_watch[queue]) begin
        watch_start_queue = ItemSlotWidth'(queue);
      end
    end
  end

  assign watch_start = choose && !watch_chosen_q && (filter_watch != '0);
  assign watch_pop   = watch_active_q && watch_queued_q && !watch_popped_q
                       && u_dut.pop[watch_queue_q];
  assign watch_leave = watch_pop && (watch_ahead_q == '0);
  assign watch_end   = watch_active_q && list_clear && u_dut.token_head.tok.slot == watch_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_chosen_q <= 1'b0;
      watch_active_q <= 1'b0;
      watch_slot_q   <= '0;
      watch_queue_q  <= '0;
      watch_queued_q <= 1'b0;
      watch_popped_q <= 1'b0;
      watch_ahead_q  <= '0;
    end else if (watch_start) begin
      watch_chosen_q <= 1'b1;
      watch_active_q <= 1'b1;
      watch_slot_q   <= u_dut.u_filter.slot_q;
      watch_queue_q  <= watch_start_queue;
      watch_queued_q <= u_dut.push[watch_start_queue];
      watch_popped_q <= 1'b0;
      watch_ahead_q  <= AheadWidth'(u_dut.queue_count[watch_start_queue]
                                    - (u_dut.pop[watch_start_queue] ? 2'd1 : 2'd0));
    end else begin
      if (watch_end) begin
        watch_active_q <= 1'b0;
      end
      if (watch_leave) begin
        watch_popped_q <= 1'b1;
      end else if (watch_pop) begin
        watch_ahead_q <= watch_ahead_q - AheadWidth'(1);
      end
    end
  end

  // Shadow of the credits the queues hold and of the results sent
  count_t results_sent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_sent_q <= '0;
    end else if (done_fire) begin
      results_sent_q <= '0;
    end else if (result_fire) begin
      results_sent_q <= results_sent_q + count_t'(1);
    end
  end

`ifdef ION_FV_INVARIANTS
  // Queue, token and result buffer contents, from their heads
  localparam int unsigned MarkWidth = idx_width(Depth) + 1;
  localparam int unsigned TokenPointerWidth = $clog2(Jobs);

  typedef logic [MarkWidth-1:0] mark_t;
  typedef logic [SlotWidth-1:0] slot_t;

  logic  [ItemSlots-1:0][1:0]                  queue_fill;
  logic  [ItemSlots-1:0]                       queue_read;
  logic  [ItemSlots-1:0]                       queue_write;
  slot_t [ItemSlots-1:0][Depth-1:0]            queue_slot;
  order_t [ItemSlots-1:0][Depth-1:0]           queue_order;
  logic  [ItemSlots-1:0][Depth-1:0]            queue_key;
  logic  [TokenPointerWidth-1:0]               token_read;
  logic  [TokenPointerWidth-1:0]               token_write;
  logic  [$clog2(Jobs+1)-1:0]                  token_fill;
  pq_end_t [Jobs-1:0]                          token_tok;
  mark_t [Jobs-1:0][ItemSlots-1:0]             token_mark;
  logic                                        result_read;
  logic                                        result_write;
  logic  [1:0]                                 result_fill;
  logic  [1:0][CellWidth-1:0]                  result_rank;

  for (genvar queue = 0; queue < ItemSlots; queue++) begin : gen_queue_view
    assign queue_fill[queue]  = u_dut.gen_queue[queue].u_queue.fill;
    assign queue_read[queue]  = u_dut.gen_queue[queue].u_queue.read_pointer;
    assign queue_write[queue] = u_dut.gen_queue[queue].u_queue.write_pointer;
    for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
      assign queue_slot[queue][entry] =
          u_dut.gen_queue[queue].u_queue.storage[(queue_read[queue] + entry) % Depth].slot;
      assign queue_order[queue][entry] =
          u_dut.gen_queue[queue].u_queue.storage[(queue_read[queue] + entry) % Depth].order;
      assign queue_key[queue][entry] = (queue_order[queue][entry][KeyWidth-1:0]
                                        == watch_q[KeyWidth-1:0]);
    end
  end

  assign token_read  = u_dut.u_tokens.read_pointer;
  assign token_write = u_dut.u_tokens.write_pointer;
  assign token_fill  = u_dut.u_tokens.fill;

  for (genvar entry = 0; entry < Jobs; entry++) begin : gen_token_view
    assign token_tok[entry]  = u_dut.u_tokens.storage[(token_read + entry) % Jobs].tok;
    assign token_mark[entry] = u_dut.u_tokens.storage[(token_read + entry) % Jobs].mark;
  end

  assign result_read  = u_dut.u_results.read_pointer;
  assign result_write = u_dut.u_results.write_pointer;
  assign result_fill  = u_dut.u_results.fill;

  for (genvar entry = 0; entry < 2; entry++) begin : gen_result_view
    assign result_rank[entry] = u_dut.u_results.storage[(result_read + entry) % 2].rank;
  end

  // Jobs in flight, oldest first: the tokens queued, the token in the
  // filter, then the job the scanner sends
  slot_t                         oldest_slot;
  logic [$clog2(Jobs+2)-1:0]     tokens_held;
  logic [Jobs-1:0][ItemSlots-1:0][1:0] mark_ahead;
  logic [ItemSlots-1:0][Depth-1:0][SlotWidth:0] entry_job;
  logic                          filter_key;
  logic [Jobs-1:0][4:0]          key_items;
  logic                          list_key_in_q;
  logic                          in_fill;
  logic                          in_drain;
  logic                          in_clear;
  count_t                        inserted_next;

  assign tokens_held = ($clog2(Jobs+2))'(token_fill) + ($clog2(Jobs+2))'(u_dut.u_filter.token_valid_q);
  assign oldest_slot = job_slot_q - slot_t'(tokens_held);
  assign in_fill     = (u_dut.phase_q == 2'd0);
  assign in_drain    = (u_dut.phase_q == 2'd2);
  assign in_clear    = (u_dut.phase_q == 2'd3);
  assign inserted_next = (32'(list_inserted_q) + 32'(list_in_valid) > Cells) ? AllCells
                         : list_inserted_q + count_t'(list_in_valid);

  always_comb begin
    for (int unsigned token = 0; token < Jobs; token++) begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        mark_ahead[token][queue] = 2'(token_mark[token][queue] - u_dut.popped_q[queue]);
      end
    end
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        entry_job[queue][entry] = '0;
        for (int unsigned token = 0; token < Jobs; token++) begin
          if (token < 32'(token_fill) && 32'(mark_ahead[token][queue]) <= entry) begin
            entry_job[queue][entry] = entry_job[queue][entry] + (SlotWidth + 1)'(1);
          end
        end
      end
    end
  end

  // Count the items of each job that carry the watched key
  assign filter_key = u_dut.beat_valid && ((u_dut.u_filter.valid_q & {
      u_dut.u_filter.order_q[3][KeyWidth-1:0] == watch_q[KeyWidth-1:0],
      u_dut.u_filter.order_q[2][KeyWidth-1:0] == watch_q[KeyWidth-1:0],
      u_dut.u_filter.order_q[1][KeyWidth-1:0] == watch_q[KeyWidth-1:0],
      u_dut.u_filter.order_q[0][KeyWidth-1:0] == watch_q[KeyWidth-1:0]}) != '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_key_in_q <= 1'b0;
    end else if (list_clear) begin
      list_key_in_q <= 1'b0;
    end else if (list_in_valid && list_in_order[KeyWidth-1:0] == watch_q[KeyWidth-1:0]) begin
      list_key_in_q <= 1'b1;
    end
  end

  logic list_key_new;
  logic [ItemSlots-1:0][Depth-1:0] queue_key_held;

  assign list_key_new = list_in_valid && list_in_order[KeyWidth-1:0] == watch_q[KeyWidth-1:0];

  for (genvar queue = 0; queue < ItemSlots; queue++) begin : gen_key_held
    for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
      assign queue_key_held[queue][entry] = (entry < 32'(queue_fill[queue]))
          && queue_key[queue][entry];
    end
  end

  for (genvar slot = 0; slot < Jobs; slot++) begin : gen_key_items
    logic [4:0] in_filter;
    logic [4:0] in_list;
    logic [4:0] in_queues;

    assign in_filter = 5'(filter_key && u_dut.u_filter.slot_q == slot_t'(slot));
    assign in_list   = (u_dut.owner_valid_q && u_dut.owner_slot_q == slot_t'(slot)) ?
        5'(list_key_in_q) + 5'(list_key_new) : 5'd0;

    always_comb begin
      in_queues = '0;
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (queue_key_held[queue][entry] && queue_slot[queue][entry] == slot_t'(slot)) begin
            in_queues = in_queues + 5'd1;
          end
        end
      end
    end

    assign key_items[slot] = in_filter + in_list + in_queues;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Buffers
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        assert (queue_fill[queue] <= 2'(Depth));
        assert (queue_write[queue] == queue_read[queue] ^ queue_fill[queue][0]);
        assert (mark_t'(u_dut.pushed_q[queue] - u_dut.popped_q[queue]) == mark_t'(queue_fill[queue]));
        assert (u_dut.credit_q[queue] <= 2'd2);
      end
      assert (32'(token_fill) <= Jobs);
      assert (token_write == token_read + TokenPointerWidth'(token_fill));
      assert (result_fill <= 2'd2 && result_write == result_read ^ result_fill[0]);

      // Jobs and slots
      assert (32'(tokens_held) + 32'(u_dut.done_pending_q) <= Jobs);
      for (int unsigned slot = 0; slot < Jobs; slot++) begin
        assert (ended_q[slot] == ((u_dut.done_pending_q && slot_t'(slot) == oldest_slot - slot_t'(1))
            || 32'(slot_t'(slot_t'(slot) - oldest_slot)) < 32'(tokens_held)));
        if (open_q[slot] || seen_q[slot]) begin
          assert (slot_t'(slot) == job_slot_q && !ended_q[slot]);
        end
        if (open_q[slot]) begin
          assert (job_k_q[slot] != '0 && 32'(job_k_q[slot]) <= Cells);
        end
      end
      if (u_dut.done_pending_q) begin
        assert (u_dut.done_q.slot == oldest_slot - slot_t'(1));
        assert (u_dut.done_q.count == u_dut.done_count_q);
        assert (in_fill || u_dut.phase_q == 2'd1);
      end
      for (int unsigned token = 0; token < Jobs; token++) begin
        if (token < 32'(token_fill)) begin
          assert (token_tok[token].slot == oldest_slot + slot_t'(token));
          assert (token_tok[token].shape.k == job_k_q[token_tok[token].slot]);
          if (token_tok[token].status == '0) begin
            assert (token_tok[token].shape.k != '0 && 32'(token_tok[token].shape.k) <= Cells);
          end
          for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
            assert (mark_ahead[token][queue] <= queue_fill[queue]);
            if (token + 1 < 32'(token_fill)) begin
              assert (mark_ahead[token][queue] <= mark_ahead[(token+1)%Jobs][queue]);
            end
          end
        end
      end
      if (u_dut.u_filter.token_valid_q) begin
        assert (u_dut.u_filter.token_q.slot == job_slot_q - slot_t'(1));
        assert (u_dut.u_filter.token_q.shape.k == job_k_q[u_dut.u_filter.token_q.slot]);
        if (u_dut.u_filter.token_q.status == '0) begin
          assert (u_dut.u_filter.token_q.shape.k != '0
                  && 32'(u_dut.u_filter.token_q.shape.k) <= Cells);
        end
      end
      if (u_dut.beat_valid) begin
        assert (u_dut.u_filter.slot_q == job_slot_q && open_q[job_slot_q]);
        assert (u_dut.u_filter.k_q == job_k_q[job_slot_q]);
      end
      assert ((u_dut.u_filter.valid_q & ~u_dut.u_filter.live_q) == '0);
      if (!u_dut.beat_valid) begin
        assert (u_dut.u_filter.live_q == '0);
      end

      // Queue entries belong to the job of the first token whose mark is past them
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (entry < 32'(queue_fill[queue])) begin
            assert (queue_slot[queue][entry] == oldest_slot + slot_t'(entry_job[queue][entry]));
            assert (u_dut.k_table_q[queue_slot[queue][entry]] == job_k_q[queue_slot[queue][entry]]);
            assert (job_k_q[queue_slot[queue][entry]] != '0
                    && 32'(job_k_q[queue_slot[queue][entry]]) <= Cells);
            if (32'(entry_job[queue][entry]) == 32'(token_fill) && !u_dut.u_filter.token_valid_q) begin
              assert (open_q[job_slot_q] && !ended_q[job_slot_q]);
            end
          end
        end
        if (!in_fill) begin
          assert (mark_ahead[0][queue] == '0);
        end
      end
      if (!in_fill) begin
        assert (token_fill != '0);
      end

      // The list's owner is the oldest job
      assert (u_dut.owner_valid_q == (u_dut.inserted_q != '0));
      if (u_dut.owner_valid_q) begin
        assert (u_dut.owner_slot_q == oldest_slot);
        assert (list_k == job_k_q[oldest_slot] && u_dut.k_table_q[oldest_slot] == list_k);
        if (u_dut.owner_slot_q == job_slot_q && !ended_q[job_slot_q]) begin
          assert (open_q[job_slot_q]);
        end
      end
      if (list_in_valid) begin
        assert (u_dut.owner_valid_q && (in_fill || u_dut.phase_q == 2'd1));
      end
      assert (u_dut.inserted_q == inserted_next);
      assert (u_dut.since_q == list_quiet_q);
      assert (list_quiet_q != '0 && list_quiet_q <= AllCells);
      assert (list_inserted_q <= AllCells && list_better_q <= list_inserted_q);

      // Drain and results
      if (in_fill || u_dut.phase_q == 2'd1) begin
        assert (list_drained_q == '0);
      end
      if (in_drain) begin
        assert (u_dut.token_ok && u_dut.owner_valid_q);
        assert (list_k == u_dut.token_head.tok.shape.k && list_quiet_q >= list_k);
        assert (u_dut.drain_left_q != '0);
        assert (list_drained_q + u_dut.drain_left_q == u_dut.done_count_q);
        assert (list_drained_q < u_dut.done_count_q);
      end
      if (in_drain || in_clear) begin
        assert (u_dut.rank_q == CellWidth'(list_drained_q));
        assert (u_dut.done_count_q == (u_dut.token_ok ? ((list_inserted_q < u_dut.token_head.tok.shape.k) ?
                                       list_inserted_q : u_dut.token_head.tok.shape.k) : '0));
        assert (results_sent_q + count_t'(result_fill) == list_drained_q);
      end
      if (in_clear) begin
        assert (list_drained_q == u_dut.done_count_q);
      end
      if (u_dut.done_pending_q) begin
        assert (results_sent_q + count_t'(result_fill) == u_dut.done_count_q);
      end
      if (!u_dut.done_pending_q && !in_drain && !in_clear) begin
        assert (results_sent_q == '0 && result_fill == '0);
      end
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (entry < 32'(result_fill)) begin
          assert (result_rank[entry] == CellWidth'(results_sent_q) + CellWidth'(entry));
        end
      end

      // The watched key is held at most once per job, and only once seen
      for (int unsigned slot = 0; slot < Jobs; slot++) begin
        assert (key_items[slot] <= 5'd1);
        if (slot_t'(slot) == job_slot_q && !seen_q[slot] && !ended_q[slot]) begin
          assert (key_items[slot] == '0);
        end
      end
      if (list_watch_in_q) begin
        assert (list_key_in_q);
      end
      if (list_key_in_q) begin
        assert (list_inserted_q != '0);
      end

      // The watched candidate
      if (watch_active_q) begin
        assert (watch_chosen_q);
        assert (32'(slot_t'(watch_slot_q - oldest_slot)) <= 32'(tokens_held));
      end
      if (watch_active_q && watch_queued_q && !watch_popped_q) begin
        assert (32'(watch_ahead_q) < 32'(queue_fill[watch_queue_q]));
        assert (queue_order[watch_queue_q][watch_ahead_q] == watch_q);
        assert (queue_slot[watch_queue_q][watch_ahead_q] == watch_slot_q);
      end
      if (watch_active_q && watch_popped_q) begin
        assert (u_dut.owner_valid_q && u_dut.owner_slot_q == watch_slot_q);
        assert ((list_in_valid && list_in_order == watch_q) || list_watch_in_q);
      end
    end
  end
`endif

`ifdef ION_FV_FILTER
  // What the list's own proof shows about its threshold
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.worst_valid && list_steady_q == 2'd2 && list_drained_q == '0) begin
        if (u_dut.worst_order < watch_q) begin
          assume (list_better_q >= list_k);
        end
        if (u_dut.worst_order == watch_q) begin
          assume (list_watch_in_q && list_better_q + count_t'(1) >= list_k);
        end
      end
    end
  end
`endif

  // Checks
  always @(posedge clk) begin
    if (rst_n) begin
      // Credits: a live slot is queued, returned or in flight, and no queue
      // or token is pushed while full
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        assert (32'(reader_credits_q[queue]) + 32'(u_dut.push[queue] || u_dut.drop[queue])
                + 32'(u_dut.queue_count[queue]) + 32'(u_dut.credit_q[queue]) == Depth);
        if (u_dut.push[queue]) begin
          assert (u_dut.queue_in_ready[queue]);
        end
      end
      if (u_dut.token_valid) begin
        assert (u_dut.token_in_ready);
      end

`ifdef ION_FV_ORDER
      // The list gets what its proof assumes: no clear with a shift, a drain
      // only k quiet cycles after the last insertion and of at most
      // min(k, inserted) entries, no insertion from the drain to the clear,
      // k held from the first insertion to the clear, and a key at most once
      assert (!(list_clear && list_shift));
      if (list_shift) begin
        assert (!list_in_valid && list_quiet_q >= list_k && list_drained_q < list_job_count);
      end
      if (list_in_valid) begin
        assert (list_drained_q == '0);
        if (list_in_order == watch_q) begin
          assert (!list_watch_in_q);
        end
      end
      if (list_inserted_q != '0 || list_drained_q != '0) begin
        assert (list_k == list_k_q);
      end
      assert (list_k != '0 && 32'(list_k) <= Cells);

      // Every insertion is of the job that owns the list, which it keeps
      // until its clear, so a later job's candidate waits for the drain
      if (u_dut.pop_any && u_dut.owner_valid_q) begin
        assert (u_dut.pop_entry.slot == u_dut.owner_slot_q);
      end

      // The watched candidate leaves its queue once, with its own key and
      // job, into a list that its job owns or that is free, and before the
      // clear that ends its job
      if (watch_pop) begin
        assert (u_dut.pop_entry.order == watch_q || watch_ahead_q != '0);
      end
      if (watch_leave) begin
        assert (u_dut.pop_entry.slot == watch_slot_q);
        assert (!u_dut.owner_valid_q || u_dut.owner_slot_q == watch_slot_q);
      end
      if (watch_end && watch_queued_q) begin
        assert (watch_popped_q && list_watch_in_q);
      end

      // The done count is min(k, inserted) for an ok token and 0 for any
      // other, and a drain sends every one of them
      if (list_clear) begin
        if (u_dut.token_ok) begin
          assert (u_dut.done_count_q == ((list_inserted_q < u_dut.token_head.tok.shape.k) ?
                                         list_inserted_q : u_dut.token_head.tok.shape.k));
          assert (list_drained_q == u_dut.done_count_q);
        end else begin
          assert (u_dut.done_count_q == '0 && list_drained_q == '0);
        end
      end
      if (result_valid) begin
        assert (result.rank == CellWidth'(results_sent_q));
      end
      if (done_valid) begin
        assert (done.count == results_sent_q);
      end

`endif

`ifdef ION_FV_FILTER
      // A candidate is filtered out only while its own job owns the list and
      // k of the job's inserted entries rank ahead of it
      if (watch_start && !u_dut.push[watch_start_queue]) begin
        assert (u_dut.owner_valid_q && u_dut.owner_slot_q == u_dut.u_filter.slot_q);
        assert (list_k == job_k_q[u_dut.u_filter.slot_q] && list_better_q >= list_k);
      end
`endif
    end
  end

`ifdef ION_FV_REACH
  // Show that the checks meet the cases they are about
  logic other_waiting;

  always_comb begin
    other_waiting = 1'b0;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      if (u_dut.queue_out_valid[queue] && u_dut.queue_head[queue].slot != u_dut.owner_slot_q) begin
        other_waiting = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (watch_leave && u_dut.owner_valid_q && other_waiting);
      cover (watch_end && watch_popped_q && u_dut.done_count_q == 9'd2);
      cover (watch_start && !u_dut.push[watch_start_queue]);
      cover (list_shift && u_dut.token_count == 3'd2 && other_waiting);
      cover (done_valid && done.count == 9'd2 && !done_ready);
    end
  end
`endif

endmodule
