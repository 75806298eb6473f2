// PQ top-k list

module ion_pq_topk
  import ion_pq_pkg::*;
#(
    parameter ion_pq_cfg_t Cfg = IonPqCfg
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            scored_valid,
    input  pq_scored_t                      scored,
    input  logic                            end_valid,
    input  pq_end_t                         end_tok,
    output logic       [ItemSlots-1:0][1:0] credit_return,
    output logic                            result_valid,
    input  logic                            result_ready,
    output pq_result_t                      result,
    output logic                            done_valid,
    input  logic                            done_ready,
    output pq_done_t                        done,
    output logic                            inserted
);

  localparam int unsigned Cells = Cfg.list_cells;
  localparam int unsigned Depth = Cfg.queue_depth;
  localparam int unsigned Jobs = Cfg.slots;
  localparam int unsigned MarkWidth = idx_width(Depth) + 1;
  localparam int unsigned ScoreWidth = 32;
  localparam int unsigned ResultDepth = 2;

  typedef logic [MarkWidth-1:0] mark_t;
  typedef logic [KWidth-1:0] count_t;
  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [$clog2(Depth+1)-1:0] fill_t;
  typedef logic [$clog2(Jobs+1)-1:0] token_fill_t;
  typedef logic [$clog2(ResultDepth+1)-1:0] result_fill_t;

  // Queue entry, one candidate that passed the filter
  typedef struct packed {
    order_t               order;
    logic                 sign;
    logic [SlotWidth-1:0] slot;
  } queue_entry_t;

  // End token with the push count of every queue when it arrived
  typedef struct packed {
    pq_end_t               tok;
    mark_t [ItemSlots-1:0] mark;
  } token_entry_t;

  typedef enum logic [1:0] {
    PhaseFill,
    PhaseSettle,
    PhaseDrain,
    PhaseClear
  } phase_e;

  localparam count_t AllCells = count_t'(Cells);
  localparam logic [ScoreWidth-2:0] NanMagnitude = Fp32CanonNan[ScoreWidth-2:0];

  // Filter outputs
  logic         [    ItemSlots-1:0]      push;
  queue_entry_t [    ItemSlots-1:0]      push_entry;
  order_t       [    ItemSlots-1:0]      push_order;
  logic         [    ItemSlots-1:0]      push_sign;
  logic         [    SlotWidth-1:0]      push_slot;
  logic         [    ItemSlots-1:0]      drop;
  logic                                  beat_valid;
  count_t                                beat_k;
  logic                                  token_valid;
  pq_end_t                               token;

  // Queues and tokens
  logic         [    ItemSlots-1:0]      queue_in_ready;
  logic         [    ItemSlots-1:0]      queue_out_valid;
  queue_entry_t [    ItemSlots-1:0]      queue_head;
  fill_t        [    ItemSlots-1:0]      queue_count;
  mark_t        [    ItemSlots-1:0]      pushed_q;
  mark_t        [    ItemSlots-1:0]      popped_q;
  token_entry_t                          token_in;
  logic                                  token_in_ready;
  logic                                  token_head_valid;
  token_entry_t                          token_head;
  logic                                  token_pop;
  token_fill_t                           token_count;
  logic                                  token_ok;
  logic         [    ItemSlots-1:0]      at_mark;
  logic         [    ItemSlots-1:0][1:0] credit_q;
  count_t       [         Jobs-1:0]      k_table_q;

  // Insertion
  logic         [    ItemSlots-1:0]      eligible;
  logic         [    ItemSlots-1:0]      pop;
  logic                                  pop_any;
  logic         [ItemSlotWidth-1:0]      pop_queue;
  queue_entry_t                          pop_entry;
  logic         [ItemSlotWidth-1:0]      round_robin_q;
  logic                                  ins_valid_q;
  order_t                                ins_order_q;
  logic                                  ins_sign_q;
  logic                                  owner_valid_q;
  logic         [    SlotWidth-1:0]      owner_slot_q;
  count_t                                list_k_q;
  count_t                                inserted_q;
  count_t                                since_q;

  // Threshold
  logic                                  threshold_gate_q;
  logic                                  threshold_gate_delay_q;
  logic         [    SlotWidth-1:0]      threshold_slot_q;
  logic         [    SlotWidth-1:0]      threshold_slot_delay_q;
  logic                                  worst_valid;
  order_t                                worst_order;

  // Drain and done
  phase_e                                phase_q;
  count_t                                drain_left_q;
  logic         [    CellWidth-1:0]      rank_q;
  count_t                                done_count_q;
  count_t                                job_count;
  logic                                  settle_ready;
  logic                                  list_clear;
  logic                                  list_shift;
  logic                                  head_valid;
  order_t                                head_order;
  logic                                  head_sign;
  logic         [   ScoreWidth-1:0]      head_ranked;
  pq_result_t                            drain_result;
  logic                                  result_in_ready;
  result_fill_t                          result_fill;
  logic                                  done_pending_q;
  pq_done_t                              done_q;

  // Filter
  ion_pq_topk_filter #(
      .Cfg(Cfg)
  ) u_filter (
      .clk            (clk),
      .rst_n          (rst_n),
      .scored_valid   (scored_valid),
      .scored         (scored),
      .end_valid      (end_valid),
      .end_tok        (end_tok),
      .threshold_valid(worst_valid && threshold_gate_delay_q),
      .threshold_slot (threshold_slot_delay_q),
      .threshold_order(worst_order),
      .push           (push),
      .push_order     (push_order),
      .push_sign      (push_sign),
      .push_slot      (push_slot),
      .drop           (drop),
      .beat_valid     (beat_valid),
      .beat_k         (beat_k),
      .token_valid    (token_valid),
      .token          (token)
  );

  // Candidate queues, one per item slot
  for (genvar queue = 0; queue < ItemSlots; queue++) begin : gen_queue
    assign push_entry[queue].order = push_order[queue];
    assign push_entry[queue].sign  = push_sign[queue];
    assign push_entry[queue].slot  = push_slot;

    ion_fifo #(
        .data_t(queue_entry_t),
        .Depth (Depth)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[queue]),
        .in_ready (queue_in_ready[queue]),
        .in_data  (push_entry[queue]),
        .out_valid(queue_out_valid[queue]),
        .out_ready(pop[queue]),
        .out_data (queue_head[queue]),
        .count    (queue_count[queue])
    );
  end

  // Count pushes and pops of each queue, and return credits
  // A live slot gives its credit back when it is dropped here or when its
  // entry leaves the queue, so one queue can return two in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
      credit_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        pushed_q[queue] <= pushed_q[queue] + mark_t'(push[queue]);
        popped_q[queue] <= popped_q[queue] + mark_t'(pop[queue]);
        credit_q[queue] <= 2'(drop[queue]) + 2'(pop[queue]);
      end
    end
  end

  assign credit_return = credit_q;

  // Record each job's k for its list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_table_q <= '0;
    end else if (beat_valid) begin
      k_table_q[push_slot] <= beat_k;
    end
  end

  // Queue end tokens behind their job's candidates
  // The mark of each queue is its push count with this cycle's pushes, so
  // the entries below the mark belong to the token's job or an older one.
  always_comb begin
    token_in.tok = token;
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      token_in.mark[queue] = pushed_q[queue] + mark_t'(push[queue]);
    end
  end

  ion_fifo #(
      .data_t(token_entry_t),
      .Depth (Jobs)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_valid),
      .in_ready (token_in_ready),
      .in_data  (token_in),
      .out_valid(token_head_valid),
      .out_ready(token_pop),
      .out_data (token_head),
      .count    (token_count)
  );

  assign token_ok = (token_head.tok.status == '0);

  // Pick the next queue in round robin
  // A queue whose pops have reached the waiting token's mark holds only
  // later jobs, which wait until this job's list is drained or cleared.
  always_comb begin
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      at_mark[queue]  = token_head_valid && (popped_q[queue] == token_head.mark[queue]);
      eligible[queue] = queue_out_valid[queue] && !at_mark[queue] && (phase_q == PhaseFill);
    end
    pop       = '0;
    pop_any   = 1'b0;
    pop_queue = round_robin_q;
    for (int unsigned offset = 0; offset < ItemSlots; offset++) begin
      if (!pop_any && eligible[round_robin_q+ItemSlotWidth'(offset)]) begin
        pop_any   = 1'b1;
        pop_queue = round_robin_q + ItemSlotWidth'(offset);
      end
    end
    pop[pop_queue] = pop_any;
    pop_entry      = queue_head[pop_queue];
  end

  // Insertion register and the owner of the list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin_q <= '0;
      ins_valid_q   <= 1'b0;
      owner_valid_q <= 1'b0;
      owner_slot_q  <= '0;
      list_k_q      <= AllCells;
      inserted_q    <= '0;
      since_q       <= AllCells;
    end else begin
      ins_valid_q <= pop_any;
      if (pop_any) begin
        round_robin_q <= pop_queue + ItemSlotWidth'(1);
      end
      if (ins_valid_q) begin
        since_q <= count_t'(1);
      end else if (since_q != AllCells) begin
        since_q <= since_q + count_t'(1);
      end
      if (list_clear) begin
        owner_valid_q <= 1'b0;
        inserted_q    <= '0;
      end else if (pop_any) begin
        if (!owner_valid_q) begin
          owner_valid_q <= 1'b1;
          owner_slot_q  <= pop_entry.slot;
          list_k_q      <= k_table_q[pop_entry.slot];
        end
        if (inserted_q != AllCells) begin
          inserted_q <= inserted_q + count_t'(1);
        end
      end
      if (phase_q == PhaseSettle && settle_ready && token_ok) begin
        list_k_q <= token_head.tok.shape.k;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_any) begin
      ins_order_q <= pop_entry.order;
      ins_sign_q  <= pop_entry.sign;
    end
  end

  // Follow the list's two-cycle threshold with its owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_gate_q       <= 1'b0;
      threshold_gate_delay_q <= 1'b0;
      threshold_slot_q       <= '0;
      threshold_slot_delay_q <= '0;
    end else begin
      threshold_gate_q       <= owner_valid_q && (phase_q == PhaseFill);
      threshold_gate_delay_q <= threshold_gate_q;
      threshold_slot_q       <= owner_slot_q;
      threshold_slot_delay_q <= threshold_slot_q;
    end
  end

  // Sorted list
  ion_pq_topk_list #(
      .Cells    (Cells),
      .payload_t(logic)
  ) u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (list_clear),
      .shift       (list_shift),
      .in_valid    (ins_valid_q),
      .in_order    (ins_order_q),
      .in_payload  (ins_sign_q),
      .k           (list_k_q),
      .head_valid  (head_valid),
      .head_order  (head_order),
      .head_payload(head_sign),
      .worst_valid (worst_valid),
      .worst_order (worst_order)
  );

  // Drain or discard at the end token
  // The drain waits k cycles after the last insertion, so that its wave has
  // passed the first k cells, and for the previous job's done to be taken.
  assign job_count = (inserted_q < token_head.tok.shape.k) ? inserted_q : token_head.tok.shape.k;
  assign settle_ready = !done_pending_q && !ins_valid_q
      && (!token_ok || since_q >= token_head.tok.shape.k);
  assign list_shift = (phase_q == PhaseDrain) && result_in_ready;
  assign list_clear = (phase_q == PhaseClear);
  assign token_pop = list_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PhaseFill;
      drain_left_q   <= '0;
      rank_q         <= '0;
      done_count_q   <= '0;
      done_pending_q <= 1'b0;
    end else begin
      unique case (phase_q)
        PhaseFill: begin
          if (token_head_valid && (&at_mark)) begin
            phase_q <= PhaseSettle;
          end
        end
        PhaseSettle: begin
          if (settle_ready) begin
            rank_q <= '0;
            if (token_ok && job_count != '0) begin
              phase_q      <= PhaseDrain;
              drain_left_q <= job_count;
              done_count_q <= job_count;
            end else begin
              phase_q      <= PhaseClear;
              done_count_q <= '0;
            end
          end
        end
        PhaseDrain: begin
          if (list_shift) begin
            drain_left_q <= drain_left_q - count_t'(1);
            rank_q       <= rank_q + CellWidth'(1);
            if (drain_left_q == count_t'(1)) begin
              phase_q <= PhaseClear;
            end
          end
        end
        PhaseClear: begin
          phase_q        <= PhaseFill;
          done_pending_q <= 1'b1;
        end
        default: begin
          phase_q <= PhaseFill;
        end
      endcase
      if (done_valid && done_ready) begin
        done_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_clear) begin
      done_q <= '{slot: token_head.tok.slot, count: done_count_q, status: token_head.tok.status};
    end
  end

  // Result of cell 0, with the score rebuilt from its order key and sign
  assign head_ranked = head_order[OrderWidth-1-:ScoreWidth];

  always_comb begin
    drain_result.slot      = token_head.tok.slot;
    drain_result.rank      = rank_q;
    drain_result.seg       = head_order[PosWidth+:SegWidth];
    drain_result.pos       = head_order[PosWidth-1:0];
    drain_result.score[31] = head_sign;
    if (head_ranked == '1) begin
      drain_result.score[30:0] = NanMagnitude;
    end else begin
      drain_result.score[30:0] = head_ranked[31] ? head_ranked[30:0] : ~head_ranked[30:0];
    end
  end

  ion_fifo #(
      .data_t(pq_result_t),
      .Depth (ResultDepth)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (list_shift),
      .in_ready (result_in_ready),
      .in_data  (drain_result),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (result),
      .count    (result_fill)
  );

  // Done follows the job's last result out of the buffer
  assign done_valid = done_pending_q && (result_fill == '0);
  assign done       = done_q;
  assign inserted   = ins_valid_q;

  // Assertions
  if (Cfg.list_cells != ListCells || Cfg.queue_depth < 2 || Cfg.slots != Slots) begin : gen_cfg_check
    $error("ion_pq_topk: configuration does not match the package's sizes");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  localparam int unsigned HeldWidth = idx_width(Depth) + 2;

  logic   [ItemSlots-1:0][HeldWidth-1:0] held_q;
  logic   [     Jobs-1:0]                ended_q;
  count_t                                results_sent_q;

  // Shadow credits, ended jobs and results of the job being drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      ended_q        <= '0;
      results_sent_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        held_q[queue] <= held_q[queue] + HeldWidth'(scored_valid && scored.live[queue])
            - HeldWidth'(credit_return[queue]);
      end
      if (end_valid) begin
        ended_q[end_tok.slot] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        ended_q[done.slot] <= 1'b0;
        results_sent_q     <= '0;
      end else if (result_valid && result_ready) begin
        results_sent_q <= results_sent_q + count_t'(1);
      end
    end
  end

  // Credits are accounted, so a queue never holds more than it gave credits for
  for (genvar queue = 0; queue < ItemSlots; queue++) begin : gen_queue_checks
    ion_pq_topk_credits_given :
    assert property (32'(held_q[queue]) <= Depth)
    else
      $error(
          "ion_pq_topk: queue %0d has %0d live slots against %0d credits",
          queue,
          held_q[queue],
          Depth
      );

    ion_pq_topk_credits_accounted :
    assert property (32'(held_q[queue]) == 32'(push[queue] || drop[queue])
        + 32'(queue_count[queue]) + 32'(credit_q[queue]))
    else
      $error(
          "ion_pq_topk: queue %0d credits not accounted, %0d held, %0d queued",
          queue,
          held_q[queue],
          queue_count[queue]
      );

    ion_pq_topk_queue_room :
    assert property (push[queue] |-> queue_in_ready[queue])
    else $error("ion_pq_topk: queue %0d full at a push", queue);
  end

  ion_pq_topk_token_room :
  assert property (token_valid |-> token_in_ready && 32'(token_count) < Jobs)
  else $error("ion_pq_topk: more end tokens than job slots");

  // Tokens come after their job's candidates, once per job
  ion_pq_topk_beat_before_end :
  assert property (scored_valid |-> !ended_q[scored.slot])
  else $error("ion_pq_topk: beat of slot %0d after its end token", scored.slot);

  ion_pq_topk_one_end :
  assert property (end_valid |-> !ended_q[end_tok.slot])
  else $error("ion_pq_topk: second end token of slot %0d", end_tok.slot);

  ion_pq_topk_end_k :
  assert property (end_valid && end_tok.status == '0 |->
    end_tok.shape.k != '0 && 32'(end_tok.shape.k) <= Cells)
  else $error("ion_pq_topk: end token with k of %0d", end_tok.shape.k);

  // The list holds one job at a time
  ion_pq_topk_one_job :
  assert property (pop_any |-> !owner_valid_q || pop_entry.slot == owner_slot_q)
  else
    $error(
        "ion_pq_topk: slot %0d inserted into the list of slot %0d", pop_entry.slot, owner_slot_q
    );

  // The end token names the job that owns the list
  ion_pq_topk_token_owner :
  assert property (phase_q == PhaseSettle && settle_ready && token_ok && owner_valid_q |->
    owner_slot_q == token_head.tok.slot && list_k_q == token_head.tok.shape.k)
  else
    $error(
        "ion_pq_topk: end token of slot %0d, k %0d for the list of slot %0d, k %0d",
        token_head.tok.slot,
        token_head.tok.shape.k,
        owner_slot_q,
        list_k_q
    );

  ion_pq_topk_drain_ok :
  assert property (list_shift |-> token_head_valid && token_ok && (&at_mark) && head_valid)
  else $error("ion_pq_topk: drain without an ok end token");

  // The list gets what its own checks assume
  count_t list_k_last_q;
  count_t inserted_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_k_last_q   <= AllCells;
      inserted_last_q <= '0;
    end else begin
      list_k_last_q   <= list_k_q;
      inserted_last_q <= inserted_q;
    end
  end

  ion_pq_topk_drain_quiet :
  assert property (list_shift |-> !ins_valid_q && since_q >= list_k_q)
  else $error("ion_pq_topk: drain %0d cycles after an insertion, k %0d", since_q, list_k_q);

  ion_pq_topk_insert_fill :
  assert property (ins_valid_q |-> owner_valid_q && (phase_q == PhaseFill || phase_q == PhaseSettle))
  else $error("ion_pq_topk: insertion during a drain or clear");

  ion_pq_topk_k_held :
  assert property (list_k_q != list_k_last_q |-> inserted_last_q == '0)
  else $error("ion_pq_topk: k of the list changed after an insertion");

  // Every candidate of a job is inserted before its list is cleared, and the
  // job's count is min(k, inserted)
  ion_pq_topk_job_inserted :
  assert property (list_clear |-> token_head_valid && (&at_mark) && !ins_valid_q)
  else $error("ion_pq_topk: list of slot %0d cleared with candidates left", token_head.tok.slot);

  ion_pq_topk_job_count :
  assert property (list_clear |-> done_count_q == (token_ok ? job_count : '0))
  else
    $error(
        "ion_pq_topk: slot %0d done with count %0d of %0d inserted",
        token_head.tok.slot,
        done_count_q,
        inserted_q
    );

  // The threshold applies only while its job owns the list
  ion_pq_topk_threshold_owner :
  assert property (threshold_gate_delay_q |-> owner_valid_q && owner_slot_q == threshold_slot_delay_q)
  else $error("ion_pq_topk: threshold of slot %0d after its list was cleared",
              threshold_slot_delay_q);

  // Results and done
  ion_pq_topk_result_order :
  assert property (result_valid |-> result.rank == CellWidth'(results_sent_q))
  else $error("ion_pq_topk: result of rank %0d after %0d results", result.rank, results_sent_q);

  ion_pq_topk_done_count :
  assert property (done_valid |-> done.count == results_sent_q)
  else $error("ion_pq_topk: done with count %0d after %0d results", done.count, results_sent_q);

  ion_pq_topk_result_stable :
  assert property (result_valid && !result_ready |=> result_valid && $stable(result))
  else $error("ion_pq_topk: result changed before it was taken");

  ion_pq_topk_done_stable :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done))
  else $error("ion_pq_topk: done changed before it was taken");

  ion_pq_topk_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
    !rst_n |-> !result_valid && !done_valid && credit_return == '0 && !inserted)
  else $error("ion_pq_topk: output active in reset");
`endif

endmodule
