// PQ top-k unit test

module tb_pq_topk;
  import ion_pq_pkg::*;

  import "DPI-C" function void tb_topk_clear();
  import "DPI-C" function int tb_topk_add(
    input int unsigned score,
    input int unsigned seg,
    input int unsigned pos
  );
  import "DPI-C" function int tb_topk_rank(input int l2);
  import "DPI-C" function longint unsigned tb_topk_item(input int rank);

  localparam int unsigned Depth = QueueDepth;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned MaxPos = (1 << PosWidth) - 2;

  typedef enum {
    OrderRandom,
    OrderAscending,
    OrderDescending,
    OrderEqual,
    OrderSpecial,
    OrderImproving,
    OrderPool
  } order_e;

  typedef enum {
    ReadyAlways,
    ReadyRandom,
    ReadyHeld
  } ready_e;

  // One job as the scanner sends it, with its expected results
  class tb_job;
    string                        name;
    pq_metric_e                   metric;
    pq_sub_e                      sub;
    logic            [KWidth-1:0] k;
    pq_status_t                   status;
    int unsigned                  items;
    pq_scored_t                   beats              [$];
    longint unsigned              expected           [$];
    int unsigned                  slot;
    int unsigned                  token_cycle;
    int unsigned                  first_result_cycle;
    int unsigned                  done_cycle;
  endclass

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b1;
  logic                                 scored_valid;
  pq_scored_t                           scored;
  logic                                 end_valid;
  pq_end_t                              end_tok;
  logic            [ItemSlots-1:0][1:0] credit_return;
  logic                                 result_valid;
  logic                                 result_ready;
  pq_result_t                           result;
  logic                                 done_valid;
  logic                                 done_ready;
  pq_done_t                             done;
  logic                                 inserted;

  // Bench state
  int unsigned                          cycle;
  int unsigned                          checks;
  int unsigned                          errors;
  int unsigned                          passed;
  int unsigned                          failed;
  int unsigned                          credits         [ItemSlots];
  bit                                   slot_busy       [    Slots];
  int unsigned                          slot_release    [    Slots];
  bit                                   slot_releasing  [    Slots];
  int unsigned                          next_slot;
  tb_job                                pending         [        $];
  int unsigned                          result_index;
  int unsigned                          beat_rate;
  ready_e                               result_mode;
  ready_e                               done_mode;
  int unsigned                          ready_rate;
  int unsigned                          hold_left;
  bit                                   hold_low;
  int unsigned                          last_progress;
  int unsigned                          inserted_count;
  int unsigned                          first_insert;
  int unsigned                          last_insert;
  int unsigned                          results_checked;
  int unsigned                          dones_checked;
  int unsigned                          items_sent;
  bit                                   quick;
  int unsigned                          credit_stalls;
  int unsigned                          waiting_cycles;
  tb_job                                result_job;
  tb_job                                done_job;
  longint unsigned                      want;

  always #5 clk = ~clk;

  ion_pq_topk #(
      .Cfg(IonPqCfg)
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

  // Checks
  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ErrorLimit) begin
        $error("[tb_pq_topk] cycle %0d: %s", cycle, what);
      end
      if (errors > ErrorLimit) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "[tb_pq_topk] stopping after %0d errors", errors);
      end
    end
  endfunction

  function automatic void finish_case(input string name, input int unsigned errors_before,
                                      input int unsigned checks_before);
    if (errors == errors_before) begin
      passed++;
      $display("[tb_pq_topk] case %s passed, %0d checks", name, checks - checks_before);
    end else begin
      failed++;
      $display("[tb_pq_topk] case %s FAILED, %0d errors", name, errors - errors_before);
    end
  endfunction

  // Scores
  function automatic logic [31:0] normal_score(input int unsigned exponent_low,
                                               input int unsigned exponent_high);
    return {1'($urandom), 8'($urandom_range(exponent_high, exponent_low)), 23'($urandom)};
  endfunction

  function automatic logic [31:0] special_score();
    case ($urandom_range(
        13
    ))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4, 5: return Fp32CanonNan;
      6: return 32'h7F7F_FFFF;
      7: return 32'hFF7F_FFFF;
      8: return 32'h0000_0001;
      9: return 32'h8000_0001;
      10: return 32'h3F80_0000;
      11: return 32'hBF80_0000;
      12: return 32'h0080_0000;
      default: return 32'h8080_0000;
    endcase
  endfunction

  function automatic logic [31:0] random_score();
    int unsigned pick = $urandom_range(99);
    if (pick < 70) begin
      return normal_score(120, 130);
    end else if (pick < 90) begin
      return normal_score(0, 254);
    end
    return special_score();
  endfunction

  // Sort finite scores in ascending numeric order, through the ranking model
  function automatic void sort_ascending(ref logic [31:0] scores[$]);
    int unsigned count = scores.size();
    tb_topk_clear();
    foreach (scores[index]) begin
      void'(tb_topk_add(scores[index], 0, index));
    end
    void'(tb_topk_rank(1));
    for (int unsigned rank = 0; rank < count; rank++) begin
      scores[rank] = tb_topk_item(rank) >> 32;
    end
  endfunction

  function automatic int unsigned items_per_beat(input pq_sub_e sub);
    case (sub)
      Sub8: return 4;
      Sub16: return 2;
      default: return 1;
    endcase
  endfunction

  // Build a job: its scores, segments, beats and expected results
  function automatic tb_job make_job(
      input string name, input pq_metric_e metric, input pq_sub_e sub, input int unsigned k,
      input int unsigned count, input order_e order, input pq_status_t status);
    tb_job              job = new();
    logic        [31:0] scores      [$];
    logic        [31:0] pool        [4];
    int unsigned        segments;
    int unsigned        first_seg;
    int unsigned        left;
    int unsigned        taken;
    int unsigned        per_beat;
    logic        [31:0] step;
    logic        [31:0] start;
    logic        [31:0] equal;

    job.name   = name;
    job.metric = metric;
    job.sub    = sub;
    job.k      = KWidth'(k);
    job.status = status;
    job.items  = count;
    per_beat   = items_per_beat(sub);

    // Scores in arrival order
    equal      = normal_score(100, 150);
    foreach (pool[index]) begin
      pool[index] = random_score();
    end
    step  = 32'($urandom_range(1, 4096));
    start = 32'h3000_0000 + 32'($urandom_range(0, 1 << 20));
    for (int unsigned index = 0; index < count; index++) begin
      case (order)
        OrderAscending, OrderDescending: scores.push_back(normal_score(1, 254));
        OrderEqual: scores.push_back(equal);
        OrderSpecial:
        scores.push_back(($urandom_range(3) == 0) ? normal_score(120, 130) : special_score());
        // Positive scores rise with their bits, so these improve strictly
        OrderImproving:
        scores.push_back(
            (metric == MetricIp) ? start + step * index : 32'h7000_0000 - start - step * index);
        OrderPool: scores.push_back(pool[$urandom_range(3)]);
        default: scores.push_back(random_score());
      endcase
    end
    if (order == OrderAscending || order == OrderDescending) begin
      sort_ascending(scores);
      if (order == OrderDescending) begin
        scores.reverse();
      end
    end

    // Segments in increasing order, each split into beats
    segments  = (count == 0) ? 0 : $urandom_range(1, (count < 8) ? count : 8);
    first_seg = $urandom_range(0, MaxSegments - segments);
    left      = count;
    taken     = 0;
    tb_topk_clear();
    for (int unsigned segment = 0; segment < segments; segment++) begin
      int unsigned size;
      int unsigned base;
      int unsigned seg;
      size = (segment == segments - 1) ? left : $urandom_range(1, left - (segments - 1 - segment));
      base = ($urandom_range(5) == 0) ? MaxPos + 1 - size : 0;
      seg  = first_seg + segment;
      for (int unsigned offset = 0; offset < size; offset += per_beat) begin
        pq_scored_t beat;
        beat.shape.metric = metric;
        beat.shape.dim    = pq_dim_e'($urandom_range(2));
        beat.shape.sub    = sub;
        beat.shape.k      = KWidth'(k);
        beat.slot         = '0;
        beat.live         = ItemSlots'((1 << per_beat) - 1);
        beat.valid        = '0;
        for (int unsigned item = 0; item < ItemSlots; item++) begin
          if (item < per_beat && offset + item < size) begin
            beat.valid[item]      = 1'b1;
            beat.cand[item].score = scores[taken];
            beat.cand[item].seg   = SegWidth'(seg);
            beat.cand[item].pos   = PosWidth'(base + offset + item);
            void'(tb_topk_add(scores[taken], seg, base + offset + item));
            taken++;
          end else begin
            beat.cand[item] = pq_cand_t'({$urandom, $urandom});
          end
        end
        job.beats.push_back(beat);
      end
      left -= size;
    end

    // Expected results from the ranking model
    if (status == '0) begin
      int unsigned ranked = tb_topk_rank(metric == MetricL2);
      for (int unsigned rank = 0; rank < k && rank < ranked; rank++) begin
        job.expected.push_back(tb_topk_item(rank));
      end
    end
    return job;
  endfunction

  function automatic pq_status_t failed_status();
    pq_status_t status = '0;
    case ($urandom_range(
        5
    ))
      0: status.seg_read_err = 1'b1;
      1: status.query_read_err = 1'b1;
      2: status.codebook_read_err = 1'b1;
      3: status.code_read_err = 1'b1;
      4: status.aborted = 1'b1;
      default: status.desc_read_err = 1'b1;
    endcase
    return status;
  endfunction

  function automatic pq_metric_e any_metric();
    return pq_metric_e'($urandom_range(1));
  endfunction

  function automatic pq_sub_e any_sub();
    return pq_sub_e'($urandom_range(2));
  endfunction

  // Drive one cycle of nothing
  task automatic idle_cycle();
    @(negedge clk);
    scored_valid = 1'b0;
    end_valid    = 1'b0;
  endtask

  function automatic bit credits_cover(input logic [ItemSlots-1:0] live);
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      if (live[queue] && credits[queue] == 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Send a job as the reader and scanner would: a free slot, each beat only
  // while a credit is held for every live slot, then the end token
  task automatic send_job(input tb_job job);
    while (slot_busy[next_slot]) begin
      idle_cycle();
    end
    job.slot                  = next_slot;
    slot_busy[next_slot]      = 1'b1;
    slot_releasing[next_slot] = 1'b0;
    next_slot                 = (next_slot + 1) % Slots;
    pending.push_back(job);
    foreach (job.beats[index]) begin
      pq_scored_t beat = job.beats[index];
      bit         sent = 1'b0;
      beat.slot = SlotWidth'(job.slot);
      while (!sent) begin
        idle_cycle();
        if (!credits_cover(beat.live)) begin
          credit_stalls++;
        end else if ($urandom_range(99) < beat_rate) begin
          scored_valid = 1'b1;
          scored       = beat;
          for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
            credits[queue] -= int'(beat.live[queue]);
          end
          items_sent += $countones(beat.valid);
          sent = 1'b1;
        end
      end
    end
    do begin
      idle_cycle();
    end while ($urandom_range(
        99
    ) >= beat_rate);
    end_valid       = 1'b1;
    end_tok.slot    = SlotWidth'(job.slot);
    end_tok.shape   = '{metric: job.metric, dim: Dim128, sub: job.sub, k: job.k};
    end_tok.status  = job.status;
    job.token_cycle = cycle + 1;
  endtask

  task automatic send_jobs(input tb_job jobs[$]);
    foreach (jobs[index]) begin
      send_job(jobs[index]);
    end
    idle_cycle();
  endtask

  // Wait for every sent job's done, then check that every credit came back
  task automatic wait_idle(input string name);
    while (pending.size() != 0) begin
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
      check(credits[queue] == Depth, $sformatf(
            "%s: queue %0d holds %0d credits after the jobs, expected %0d",
            name,
            queue,
            credits[queue],
            Depth
            ));
    end
    check(!result_valid && !done_valid, $sformatf("%s: output valid with no job left", name));
  endtask

  task automatic run_jobs(input string name, input tb_job jobs[$]);
    send_jobs(jobs);
    wait_idle(name);
  endtask

  // Ready of the result and done ports
  always @(negedge clk) begin
    if (hold_left == 0) begin
      hold_low  = !hold_low;
      hold_left = hold_low ? $urandom_range(3000, 300) : $urandom_range(400, 40);
    end else begin
      hold_left--;
    end
    case (result_mode)
      ReadyAlways: result_ready = 1'b1;
      ReadyRandom: result_ready = ($urandom_range(99) < ready_rate);
      default: result_ready = !hold_low && ($urandom_range(99) < ready_rate);
    endcase
    case (done_mode)
      ReadyAlways: done_ready = 1'b1;
      ReadyRandom: done_ready = ($urandom_range(99) < ready_rate);
      default: done_ready = !hold_low && ($urandom_range(99) < ready_rate);
    endcase
  end

  // Monitor: credits, insertions, results and done
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int unsigned queue = 0; queue < ItemSlots; queue++) begin
        if (credit_return[queue] != 0) begin
          check(credit_return[queue] <= 2, $sformatf(
                "queue %0d returned %0d credits in a cycle", queue, credit_return[queue]));
          credits[queue] += credit_return[queue];
          last_progress = cycle;
          check(credits[queue] <= Depth, $sformatf(
                "queue %0d returned more credits than were taken (%0d held)", queue, credits[queue]
                ));
        end
      end

      if (inserted) begin
        if (inserted_count == 0) begin
          first_insert = cycle;
        end
        inserted_count++;
        last_insert   = cycle;
        last_progress = cycle;
      end

      if (result_valid && result_ready) begin
        last_progress = cycle;
        if (pending.size() == 0) begin
          check(1'b0, "result with no job in flight");
        end else begin
          result_job = pending[0];
          if (result_index == 0) begin
            result_job.first_result_cycle = cycle;
          end
          if (result_index >= result_job.expected.size()) begin
            check(1'b0, $sformatf(
                  "%s: result %0d past the %0d expected",
                  result_job.name,
                  result_index,
                  result_job.expected.size()
                  ));
          end else begin
            want = result_job.expected[result_index];
            results_checked++;
            check(
                result.slot == SlotWidth'(result_job.slot)
                  && result.rank == CellWidth'(result_index)
                  && result.score == want[63:32] && result.seg == SegWidth'(want[31:24])
                  && result.pos == want[23:0],
                $sformatf(
                "%s: rank %0d is slot %0d rank %0d score %08h seg %0d pos %0d, expected slot %0d score %08h seg %0d pos %0d",
                result_job.name,
                result_index,
                result.slot,
                result.rank,
                result.score,
                result.seg,
                result.pos,
                result_job.slot,
                want[63:32],
                want[31:24],
                want[23:0]
                ));
          end
          result_index++;
        end
      end

      if (done_valid && done_ready) begin
        last_progress = cycle;
        if (pending.size() == 0) begin
          check(1'b0, "done with no job in flight");
        end else begin
          done_job = pending.pop_front();
          dones_checked++;
          done_job.done_cycle = cycle;
          check(
              done.slot == SlotWidth'(done_job.slot)
                && 32'(done.count) == done_job.expected.size()
                && done.status == done_job.status && result_index == done_job.expected.size(),
              $sformatf(
              "%s: done slot %0d count %0d status %04h after %0d results, expected slot %0d count %0d status %04h",
              done_job.name,
              done.slot,
              done.count,
              done.status,
              result_index,
              done_job.slot,
              done_job.expected.size(),
              done_job.status
              ));
          result_index = 0;
          slot_release[done_job.slot] = cycle + $urandom_range(0, 24);
          slot_releasing[done_job.slot] = 1'b1;
        end
      end

      // Free a slot some cycles after its done, as the completion write would
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_releasing[slot] && cycle >= slot_release[slot]) begin
          slot_releasing[slot] = 1'b0;
          slot_busy[slot]      = 1'b0;
        end
      end
    end
  end

  // Cover: a later job's candidates wait in the queues behind a drain or
  // clear, read from the design for this count only
  always @(posedge clk) begin
    if (rst_n && u_dut.token_head_valid && (u_dut.queue_out_valid & u_dut.at_mark) != '0) begin
      waiting_cycles++;
    end
  end

  // Every valid and ready output is low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (result_valid !== 1'b0 || done_valid !== 1'b0 || inserted !== 1'b0
          || credit_return !== '0) begin
        check(1'b0, "output active while in reset");
      end
    end
  end

  // Stop a run that makes no progress
  always @(posedge clk) begin
    if (rst_n && pending.size() != 0 && cycle - last_progress > StallLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_pq_topk] no progress for %0d cycles with %0d jobs in flight", StallLimit,
             pending.size());
    end
  end

  function automatic void reset_bench();
    foreach (credits[queue]) begin
      credits[queue] = Depth;
    end
    foreach (slot_busy[slot]) begin
      slot_busy[slot]      = 1'b0;
      slot_releasing[slot] = 1'b0;
    end
    next_slot = 0;
    pending.delete();
    result_index  = 0;
    scored_valid  = 1'b0;
    end_valid     = 1'b0;
    scored        = '0;
    end_tok       = '0;
    last_progress = cycle;
  endfunction

  function automatic void set_traffic(input int unsigned beats, input ready_e results,
                                      input ready_e dones, input int unsigned rate);
    beat_rate   = beats;
    result_mode = results;
    done_mode   = dones;
    ready_rate  = rate;
  endfunction

  // Cases
  initial begin
    tb_job       jobs          [$];
    int unsigned errors_before;
    int unsigned checks_before;
    int unsigned scale;
    int unsigned count;
    int unsigned k;
    int unsigned settled;
    order_e      kind;
    pq_status_t  status;
    tb_job       job;
    real         rate;

    quick = $test$plusargs("quick");
    scale = quick ? 1 : 4;
    hold_left = 0;
    hold_low = 1'b1;
    set_traffic(100, ReadyAlways, ReadyAlways, 100);
    reset_bench();
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Random scores on both metrics and every M
    $display("[tb_pq_topk] random jobs, random k, both metrics, M of 8, 16 and 32");
    errors_before = errors;
    checks_before = checks;
    set_traffic(80, ReadyRandom, ReadyRandom, 70);
    jobs.delete();
    for (int unsigned index = 0; index < 10 * scale; index++) begin
      jobs.push_back(make_job(
                     $sformatf(
                         "random %0d", index
                     ),
                     any_metric(),
                     any_sub(),
                     $urandom_range(
                         1, ListCells
                     ),
                     $urandom_range(
                         1, 1500
                     ),
                     OrderRandom,
                     '0
                     ));
    end
    run_jobs("random", jobs);
    finish_case("random", errors_before, checks_before);

    // Ordered, equal and tied scores
    $display("[tb_pq_topk] ascending, descending, all-equal and pooled scores");
    errors_before = errors;
    checks_before = checks;
    set_traffic(100, ReadyRandom, ReadyAlways, 80);
    jobs.delete();
    for (int unsigned metric = 0; metric < 2; metric++) begin
      for (int unsigned sub = 0; sub < 3; sub++) begin
        for (int unsigned order = 0; order < 4; order++) begin
          kind = (order == 0) ? OrderAscending : (order == 1) ? OrderDescending
               : (order == 2) ? OrderEqual : OrderPool;
          jobs.push_back(make_job(
                         $sformatf(
                             "%s metric %0d sub %0d", kind.name(), metric, sub
                         ),
                         pq_metric_e'(metric),
                         pq_sub_e'(sub),
                         (order == 0) ? 1 : (order == 1) ? 100 : (order == 2) ? 256 : 37,
                         $urandom_range(
                             200, 400 * scale
                         ),
                         kind,
                         '0
                         ));
        end
      end
    end
    run_jobs("orders", jobs);
    finish_case("orders", errors_before, checks_before);

    // NaN, both zeros, infinities and subnormals
    $display("[tb_pq_topk] NaN, both zeros and infinities");
    errors_before = errors;
    checks_before = checks;
    set_traffic(90, ReadyRandom, ReadyRandom, 60);
    jobs.delete();
    for (int unsigned index = 0; index < 6 * scale; index++) begin
      jobs.push_back(make_job(
                     $sformatf(
                         "special %0d", index
                     ),
                     pq_metric_e'(index % 2),
                     any_sub(),
                     (index % 3 == 0) ? 256 : $urandom_range(
                         1, 64
                     ),
                     $urandom_range(
                         20, 600
                     ),
                     OrderSpecial,
                     '0
                     ));
    end
    run_jobs("specials", jobs);
    finish_case("specials", errors_before, checks_before);

    // Every k from 1 to 256
    $display("[tb_pq_topk] every k from 1 to %0d", ListCells);
    errors_before = errors;
    checks_before = checks;
    set_traffic(100, ReadyAlways, ReadyAlways, 100);
    jobs.delete();
    for (k = 1; k <= ListCells; k += quick ? 17 : 1) begin
      count = $urandom_range(k > 8 ? k - 8 : 1, k + 200);
      jobs.push_back(make_job(
                     $sformatf("k %0d", k), any_metric(), any_sub(), k, count, OrderRandom, '0));
    end
    jobs.push_back(make_job("k 1 again", MetricIp, Sub8, 1, 500, OrderRandom, '0));
    jobs.push_back(make_job("k 2", MetricL2, Sub16, 2, 500, OrderRandom, '0));
    jobs.push_back(make_job("k 255", MetricIp, Sub32, 255, 700, OrderRandom, '0));
    jobs.push_back(make_job("k 256", MetricL2, Sub8, 256, 900, OrderRandom, '0));
    run_jobs("k sweep", jobs);
    finish_case("k sweep", errors_before, checks_before);

    // k past the job's items, and empty jobs
    $display("[tb_pq_topk] k larger than the job's items, and empty jobs");
    errors_before = errors;
    checks_before = checks;
    set_traffic(70, ReadyRandom, ReadyRandom, 50);
    jobs.delete();
    for (int unsigned index = 0; index < 8 * scale; index++) begin
      k = $urandom_range(2, ListCells);
      case (index % 4)
        0:
        jobs.push_back(make_job(
                       $sformatf("empty %0d", index), any_metric(), any_sub(), k, 0, OrderRandom, '0
                       ));
        1:
        jobs.push_back(
            make_job(
            $sformatf("one item %0d", index), any_metric(), any_sub(), k, 1, OrderRandom, '0));
        2:
        jobs.push_back(make_job(
                       $sformatf(
                           "short %0d", index
                       ),
                       any_metric(),
                       any_sub(),
                       k,
                       $urandom_range(
                           1, k - 1
                       ),
                       OrderRandom,
                       '0
                       ));
        default:
        jobs.push_back(make_job(
                       $sformatf("exact %0d", index), any_metric(), any_sub(), k, k, OrderRandom, '0
                       ));
      endcase
    end
    run_jobs("short jobs", jobs);
    finish_case("short jobs", errors_before, checks_before);

    // Failed status tokens, discarded with no drain
    $display("[tb_pq_topk] jobs ended by failed status tokens");
    errors_before = errors;
    checks_before = checks;
    set_traffic(90, ReadyRandom, ReadyRandom, 60);
    jobs.delete();
    for (int unsigned index = 0; index < 8 * scale; index++) begin
      if (index % 2 == 1) begin
        jobs.push_back(make_job(
                       $sformatf(
                           "ok %0d", index
                       ),
                       any_metric(),
                       any_sub(),
                       $urandom_range(
                           1, ListCells
                       ),
                       $urandom_range(
                           0, 800
                       ),
                       OrderRandom,
                       '0
                       ));
      end else if (index % 4 == 0) begin
        status = '0;
        status.invalid_desc = 1'b1;
        jobs.push_back(make_job(
                       $sformatf(
                           "invalid %0d", index
                       ),
                       any_metric(),
                       any_sub(),
                       $urandom_range(
                           0, 511
                       ),
                       0,
                       OrderRandom,
                       status
                       ));
      end else begin
        jobs.push_back(make_job(
                       $sformatf(
                           "failed %0d", index
                       ),
                       any_metric(),
                       any_sub(),
                       $urandom_range(
                           1, ListCells
                       ),
                       $urandom_range(
                           0, 800
                       ),
                       OrderRandom,
                       failed_status()
                       ));
      end
    end
    run_jobs("failed tokens", jobs);
    finish_case("failed tokens", errors_before, checks_before);

    // Drains held back while short jobs follow a long one
    $display("[tb_pq_topk] back-to-back jobs with held drains");
    errors_before = errors;
    checks_before = checks;
    set_traffic(100, ReadyHeld, ReadyHeld, 70);
    jobs.delete();
    for (int unsigned round = 0; round < scale; round++) begin
      jobs.push_back(make_job(
                     $sformatf(
                         "long k 256 round %0d", round
                     ),
                     any_metric(),
                     Sub8,
                     256,
                     2000 + $urandom_range(
                         1000
                     ),
                     OrderRandom,
                     '0
                     ));
      jobs.push_back(
          make_job(
          $sformatf("short k 1 round %0d", round), any_metric(), Sub8, 1, 40, OrderRandom, '0));
      jobs.push_back(
          make_job(
          $sformatf("short k 3 round %0d", round), any_metric(), Sub16, 3, 60, OrderImproving, '0));
      jobs.push_back(make_job(
                     $sformatf("empty round %0d", round), any_metric(), Sub32, 5, 0, OrderRandom, '0
                     ));
      jobs.push_back(make_job(
                     $sformatf(
                         "short k 200 round %0d", round
                     ),
                     any_metric(),
                     Sub8,
                     200,
                     300,
                     OrderDescending,
                     '0
                     ));
      jobs.push_back(make_job(
                     $sformatf(
                         "failed round %0d", round
                     ),
                     any_metric(),
                     Sub8,
                     20,
                     100,
                     OrderRandom,
                     failed_status()
                     ));
    end
    credit_stalls  = 0;
    waiting_cycles = 0;
    run_jobs("held drains", jobs);
    $display(
        "[tb_pq_topk] %0d cycles with a later job waiting in the queues, %0d beats held for credits",
        waiting_cycles, credit_stalls);
    check(waiting_cycles > 1000, $sformatf(
          "held drains: later jobs waited only %0d cycles", waiting_cycles));
    check(credit_stalls > 1000, $sformatf(
          "held drains: beats waited for credits only %0d times", credit_stalls));
    finish_case("held drains", errors_before, checks_before);

    // Improving order, so that every item passes the filter
    $display("[tb_pq_topk] candidates in improving order, insertion rate");
    errors_before = errors;
    checks_before = checks;
    set_traffic(100, ReadyAlways, ReadyAlways, 100);
    for (int unsigned metric = 0; metric < 2; metric++) begin
      for (int unsigned sub = 0; sub < 3; sub++) begin
        count = quick ? 600 : 3000;
        job = make_job(
            $sformatf(
                "improving metric %0d sub %0d", metric, sub
            ),
            pq_metric_e'(metric),
            pq_sub_e'(sub),
            1 + 85 * sub,
            count,
            OrderImproving,
            '0
        );
        jobs.delete();
        jobs.push_back(job);
        inserted_count = 0;
        run_jobs("improving", jobs);
        rate = real'(inserted_count) / real'(last_insert - first_insert + 1);
        $display("[tb_pq_topk] M of %0d, %s: %0d insertions in %0d cycles, %0.3f a cycle",
                 8 << sub, pq_metric_e'(metric) == MetricIp ? "inner product" : "L2",
                 inserted_count, last_insert - first_insert + 1, rate);
        check(inserted_count == count, $sformatf(
              "%s: %0d of %0d improving items inserted", job.name, inserted_count, count));
        check(rate >= 0.99, $sformatf("%s: insertion rate %0.3f below one a cycle", job.name, rate
              ));
      end
    end
    finish_case("improving order", errors_before, checks_before);

    // Latency from the end token to the first result and to done
    $display("[tb_pq_topk] drain latency");
    errors_before = errors;
    checks_before = checks;
    set_traffic(100, ReadyAlways, ReadyAlways, 100);
    for (int unsigned pick = 0; pick < 3; pick++) begin
      k   = (pick == 0) ? 1 : (pick == 1) ? 100 : 256;
      job = make_job($sformatf("latency k %0d", k), MetricL2, Sub8, k, 1000, OrderRandom, '0);
      jobs.delete();
      jobs.push_back(job);
      run_jobs("latency", jobs);
      settled = (last_insert > job.token_cycle) ? last_insert : job.token_cycle;
      $display(
          "[tb_pq_topk] k of %0d: first result %0d cycles after the end token and %0d after the later of it and the last insertion, done %0d cycles after the first result",
          k, job.first_result_cycle - job.token_cycle, job.first_result_cycle - settled,
          job.done_cycle - job.first_result_cycle);
      check(job.first_result_cycle - settled <= k + 8, $sformatf(
            "%s: first result %0d cycles after the end token and the last insertion",
            job.name,
            job.first_result_cycle - settled
            ));
      check(job.done_cycle - job.first_result_cycle <= k + 4, $sformatf(
            "%s: drain of %0d results took %0d cycles",
            job.name,
            k,
            job.done_cycle - job.first_result_cycle
            ));
    end
    finish_case("latency", errors_before, checks_before);

    // Reset in mid-traffic, then a beat in the first cycle after it
    $display("[tb_pq_topk] reset in mid-traffic");
    errors_before = errors;
    checks_before = checks;
    set_traffic(90, ReadyRandom, ReadyRandom, 50);
    jobs.delete();
    for (int unsigned index = 0; index < 6; index++) begin
      jobs.push_back(make_job(
                     $sformatf(
                         "cut %0d", index
                     ),
                     any_metric(),
                     any_sub(),
                     $urandom_range(
                         1, ListCells
                     ),
                     $urandom_range(
                         300, 1200
                     ),
                     OrderRandom,
                     '0
                     ));
    end
    fork
      begin
        fork
          send_jobs(jobs);
        join_none
        repeat (1500) @(negedge clk);
        disable fork;
      end
    join
    rst_n = 1'b0;
    reset_bench();
    repeat (5) @(negedge clk);
    jobs.delete();
    jobs.push_back(make_job("after reset", MetricIp, Sub8, 50, 400, OrderRandom, '0));
    jobs.push_back(make_job("after reset 2", MetricL2, Sub16, 256, 600, OrderRandom, '0));
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        set_traffic(100, ReadyRandom, ReadyRandom, 50);
        run_jobs("after reset", jobs);
      end
    join
    finish_case("reset", errors_before, checks_before);

    $display("[tb_pq_topk] %0d results and %0d done records checked, %0d items sent",
             results_checked, dones_checked, items_sent);
    $display("[tb_pq_topk] %0d checks, %0d errors", checks, errors);
    $display("[tb_pq_topk] %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("[tb_pq_topk] %0d cases failed", failed);
    end
    $finish;
  end

endmodule
