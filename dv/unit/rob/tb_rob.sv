// Reorder buffer unit test

module tb_rob;
  import ion_pkg::*;
  import tb_rob_pkg::*;

  localparam int unsigned CaseTimeout = 400_000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned ProgressLimit = 20_000;
  localparam int unsigned ReportInterval = 50_000;

  // Build under test
`ifdef ION_BUILD_Q
  localparam ion_cfg_t Cfg = IonCfgQ;
`else
  localparam ion_cfg_t Cfg = IonCfgS;
`endif

  logic        clk = 1'b0;
  int unsigned passed;
  int unsigned failed;
  int unsigned case_errors;
  tb_rob_env   env;

  always #5 clk = ~clk;

  tb_rob_if u_if (.clk(clk));

  ion_rob #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (u_if.rst_n),
      .req_valid_i   (u_if.req_valid),
      .req_ready_o   (u_if.req_ready),
      .req_i         (u_if.req),
      .row_ar_valid_o(u_if.ar_valid),
      .row_ar_ready_i(u_if.ar_ready),
      .row_ar_o      (u_if.ar),
      .row_r_valid_i (u_if.r_valid),
      .row_r_i       (u_if.r),
      .rel_valid_o   (u_if.rel_valid),
      .rel_ready_i   (u_if.rel_ready),
      .rel_o         (u_if.rel),
      .drop_valid_o  (u_if.drop_valid),
      .drop_slot_o   (u_if.drop_slot)
  );

  // Cycle loop of the environment
  always @(negedge clk) begin
    if (env != null) begin
      env.drive();
    end
  end

  always @(posedge clk) begin
    if (env != null) begin
      env.sample();
    end
  end

  // Stop a run that makes no progress or keeps failing
  // Progress is any handshake of the unit's four interfaces.
  int unsigned idle_cycles = 0;

  always @(posedge clk) begin
    if (!u_if.rst_n || (u_if.req_valid && u_if.req_ready) || (u_if.ar_valid && u_if.ar_ready)
        || u_if.r_valid || (u_if.rel_valid && u_if.rel_ready)) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
    if (idle_cycles > ProgressLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_rob] watchdog: no progress for %0d cycles", ProgressLimit);
    end
    if (env != null && env.errors > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_rob] stopping after %0d errors", env.errors);
    end
  end

  // Report progress as the run goes
  always @(posedge clk) begin
    if (env != null && env.cycle % ReportInterval == 0 && env.cycle != 0) begin
      $display(
          "[tb_rob] cycle %0d: case %s, %0d units released, %0d reads and %0d beats outstanding",
          env.cycle, env.profile.name, env.rel_count, env.reads_outstanding, env.beats_outstanding);
    end
  end

  task automatic start_case(input string name);
    case_errors = env.errors;
    $display("[tb_rob] case %s", name);
    env.profile = new();
    env.profile.name = name;
    env.stimulus.jobs_made = 0;
    env.generate_more = 1'b1;
    env.force_rel_ready = 1'b0;
    env.rel_grants = 0;
    env.hold_memory = 1'b0;
    env.clear_stats();
  endtask

  // Memory latency of the case, in cycles
  task automatic set_latency(input int unsigned low, input int unsigned high);
    env.profile.latency_min = low;
    env.profile.latency_max = high;
  endtask

  // Jobs of bags_min to bags_max bags, each of rows_min to rows_max rows
  task automatic set_bags(input int unsigned bags_min, input int unsigned bags_max,
                          input int unsigned rows_min, input int unsigned rows_max);
    env.profile.bags_min = bags_min;
    env.profile.bags_max = bags_max;
    env.profile.rows_min = rows_min;
    env.profile.rows_max = rows_max;
  endtask

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (!(env.stimulus.jobs_made >= env.profile.jobs && env.idle())) begin
      @(negedge clk);
      waited++;
      if (waited > CaseTimeout) begin
        env.report($sformatf(
                   "case %s did not drain: %0d entries, %0d reads awaiting AR",
                   env.profile.name,
                   env.expected.size(),
                   env.awaiting_ar.size()
                   ));
        break;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic end_case();
    $display(
        "[tb_rob] %s: %0d reads, %0d beats and %0d tokens released, %0d error beats, peak %0d reads and %0d beats outstanding",
        env.profile.name, env.ar_count, env.beats_released, env.tokens_released, env.error_beats,
        env.max_reads, env.max_beats);
    if (env.q8_rows != 0) begin
      $display(
          "[tb_rob] %s: %0d Q8 rows, %0d split (%0d with only the last beat in the second part), errors on the first part only %0d, second only %0d, both %0d",
          env.profile.name, env.q8_rows, env.q8_split_rows, env.q8_tail_rows, env.q8_err_first,
          env.q8_err_second, env.q8_err_both);
    end
    if (env.errors == case_errors) begin
      passed++;
      $display("[tb_rob] %s: passed", env.profile.name);
    end else begin
      failed++;
      $display("[tb_rob] %s: FAILED (%0d errors)", env.profile.name, env.errors - case_errors);
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    u_if.rst_n = 1'b0;
    repeat (3) @(negedge clk);
    env.clear();

    // Release between the edges so that the next edge is the first one out of reset
    @(posedge clk);
    #2 u_if.rst_n = 1'b1;
  endtask

  // Let the returned data go with release always ready, and count the cycles without a release
  task automatic expect_release_without_gaps(input string unit_name);
    int unsigned cycles;
    int unsigned gaps;
    while (env.stimulus.jobs_made < env.profile.jobs || env.stimulus.pending.size() != 0
           || u_if.req_valid || !env.all_returned()) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    env.force_rel_ready = 1'b1;
    cycles = 0;
    gaps = 0;
    while (env.expected.size() != 0 && cycles < 2000) begin
      if (!u_if.rel_valid) begin
        gaps++;
        $display("[tb_rob] no release in cycle %0d, %0d entries left", env.cycle,
                 env.expected.size());
      end
      @(negedge clk);
      cycles++;
    end
    $display("[tb_rob] %0d %s released in %0d cycles with %0d gaps", env.rel_count, unit_name,
             cycles, gaps);
    if (gaps != 0) begin
      env.report($sformatf("%0d cycles without a release while returned data waited", gaps));
    end
    wait_idle();
  endtask

  // Restart the stimulus and expect a request in the first cycle out of reset
  task automatic expect_first_request();
    env.stimulus.jobs_made = 0;
    @(posedge clk);
    if (!u_if.req_valid) begin
      env.report("no request in the first cycle after reset");
    end
    wait_idle();
  endtask

  function automatic void expect_ratio(input string what, input int unsigned count,
                                       input int unsigned first, input int unsigned last,
                                       input int unsigned percent);
    int unsigned span;
    span = last - first + 1;
    $display("[tb_rob] %s: %0d in %0d cycles", what, count, span);
    if (count == 0 || count * 100 < span * percent) begin
      env.report($sformatf("%s: %0d in %0d cycles, below %0d%%", what, count, span, percent));
    end
  endfunction

  // Reset while a Q8 row's last beat has left and the rest of the row is held back
  // Round 0 uses unsplit rows, round 1 split rows, and round 2 also lets part of
  // the rest of the row go before the reset.
  task automatic run_q8_reset_after_lead();
    int unsigned cycles;
    int unsigned grants;
    tb_rob_entry row;

    for (int unsigned round = 0; round < 3; round++) begin
      start_case($sformatf("Q8 reset after a row's last beat, round %0d", round));
      env.profile.q8_percent = 100;
      env.profile.rel_rate   = 0;
      set_latency(1, 30);
      env.profile.split_percent = (round == 0) ? 0 : (round == 1) ? 100 : 50;
      set_bags(1, 1, 3, 6);
      env.profile.jobs = 1;

      // Wait for the first row to be offered
      cycles = 0;
      while (!u_if.rel_valid && cycles < 2000) begin
        @(posedge clk);
        #1;
        cycles++;
      end
      if (!u_if.rel_valid || env.expected.size() == 0 || !env.expected[0].q8()) begin
        env.report("no Q8 row offered before the reset");
        apply_reset();
        wait_idle();
        end_case();
        continue;
      end
      row = env.expected[0];

      // Let the last beat go, and in round 2 some of the others
      grants = (round == 2) ? 1 + $urandom_range(row.row_beats() - 2, 1) : 1;
      env.rel_grants = grants;
      cycles = 0;
      while (row.released < grants && cycles < 100) begin
        @(posedge clk);
        #1;
        cycles++;
      end

      // Hold the rest of the row back, then reset
      repeat (8) @(posedge clk);
      #1;
      $display("[tb_rob] reset with %0d of %0d beats of a Q8 row (D = %0d, %0d part%s) released",
               row.released, row.row_beats(), int'(row.req.tok.row_beats) * 16, row.parts.size(),
               row.parts.size() == 1 ? "" : "s");
      if (row.released != grants || !u_if.rel_valid || env.expected.size() == 0
          || env.expected[0] != row) begin
        env.report(
            $sformatf(
            "row not held with %0d of %0d beats released before the reset", grants, row.row_beats()
            ));
      end
      apply_reset();

      // Fresh Q8 rows, the first of them offered first
      env.profile.rel_rate = 60;
      set_latency(1, 60);
      env.profile.split_percent = 30;
      env.profile.bags_max = 2;
      env.profile.rows_min = 1;
      env.profile.jobs = 3;
      env.stimulus.jobs_made = 0;
      cycles = 0;
      while (env.expected.size() == 0 && cycles < 100) begin
        @(posedge clk);
        #1;
        cycles++;
      end
      if (env.expected.size() == 0 || !env.expected[0].q8()) begin
        env.report("the first entry after the reset is not a Q8 row");
      end
      wait_idle();
      if (env.q8_rows == 0) begin
        env.report("no Q8 row released after the reset");
      end
      end_case();
    end
  endtask

  // Release of Q8 rows, build Q only
  task automatic run_q8_cases();
    int unsigned cycles;
    string       missing;

    // Every dimension, with every split point of its row
    start_case("Q8 dimension and split sweep");
    env.profile.q8_percent  = 100;
    env.profile.dim_sweep   = 1'b1;
    env.profile.split_sweep = 1'b1;
    set_latency(1, 200);
    env.profile.ar_rate = 80;
    env.profile.r_rate = 80;
    env.profile.rel_rate = 80;
    env.profile.err_percent = 2;
    set_bags(1, 2, Q8MaxBeats, Q8MaxBeats + 4);
    env.profile.jobs = 2 * Q8Dims;
    wait_idle();
    for (int unsigned dim = 0; dim < Q8Dims; dim++) begin
      $display("[tb_rob] D = %0d: %0d rows, %0d split", Q8DimMin + Q8DimStep * dim,
               env.q8_dim_rows[dim], env.q8_dim_splits[dim]);
    end
    missing = env.missing_splits();
    if (missing != "") begin
      env.report($sformatf("no Q8 row released at dimension/split point%s", missing));
    end
    end_case();

    // bf16 and Q8 jobs mixed, random order, latency and backpressure
    start_case("Q8 and bf16 mixed");
    env.profile.q8_percent = 50;
    set_latency(1, 300);
    env.profile.ar_rate = 80;
    env.profile.r_rate = 70;
    env.profile.rel_rate = 70;
    env.profile.err_percent = 2;
    env.profile.split_percent = 30;
    env.profile.rows_max = 12;
    env.profile.jobs = 60;
    wait_idle();
    if (env.q8_rows == 0 || env.q8_split_rows == 0 || env.beats_released <= env.q8_rows * 3) begin
      env.report("the mixed case released no Q8 rows, no split rows or no bf16 rows");
    end
    end_case();

    // Errors on either part of split rows
    start_case("Q8 split rows with errors");
    env.profile.q8_percent = 100;
    env.profile.latency_max = 150;
    env.profile.r_rate = 70;
    env.profile.err_percent = 12;
    env.profile.split_percent = 60;
    env.profile.jobs = 40;
    wait_idle();
    if (env.q8_err_first == 0 || env.q8_err_second == 0 || env.q8_err_both == 0
        || env.q8_tail_rows == 0) begin
      env.report($sformatf(
                 "split rows with errors on the first part %0d, second %0d, both %0d, tail-only %0d",
                 env.q8_err_first,
                 env.q8_err_second,
                 env.q8_err_both,
                 env.q8_tail_rows
                 ));
    end
    end_case();

    // Second parts that reach the unit long after their first parts returned
    start_case("Q8 split rows with request gaps");
    env.profile.q8_percent = 100;
    env.profile.req_rate   = 15;
    set_latency(1, 8);
    env.profile.split_percent = 70;
    env.profile.rows_max = 12;
    env.profile.jobs = 40;
    wait_idle();
    if (env.ar_count <= MaxReads) begin
      env.report($sformatf("%0d reads, too few to reuse every tag", env.ar_count));
    end
    end_case();

    // Every buffer beat reserved by Q8 rows whose last beats are held back
    start_case("Q8 buffer full waiting for last beats");
    env.profile.q8_percent = 100;
    set_latency(20, 60);
    env.profile.last_delay_min = 1500;
    env.profile.last_delay_max = 2500;
    env.profile.split_percent  = 40;
    set_bags(1, 2, 30, 60);
    env.profile.jobs = 8;
    wait_idle();
    $display(
        "[tb_rob] peak of %0d rows waiting for their last beats, %0d cycles of second parts waiting for space",
        env.max_waiting_rows, env.second_waits);
    if (env.max_beats <= MaxBeats - Q8MaxBeats || env.second_waits == 0) begin
      env.report($sformatf(
                 "peak of %0d beats outstanding and %0d second-part waits, expected over %0d and some",
                 env.max_beats,
                 env.second_waits,
                 MaxBeats - Q8MaxBeats
                 ));
    end
    end_case();

    // Heavy backpressure on release
    start_case("Q8 release backpressure");
    env.profile.q8_percent = 70;
    env.profile.latency_max = 20;
    env.profile.rel_rate = 10;
    env.profile.split_percent = 40;
    env.profile.jobs = 20;
    wait_idle();
    end_case();

    // Returned Q8 rows leave one beat per cycle
    start_case("Q8 release without bubbles");
    env.profile.q8_percent = 70;
    env.profile.latency_max = 20;
    env.profile.rel_rate = 0;
    env.profile.split_percent = 50;
    env.profile.beats_max = 6;
    env.profile.bags_max = 3;
    env.profile.rows_max = 5;
    env.profile.jobs = 6;
    expect_release_without_gaps("units");
    end_case();

    // Reset with the buffer full of Q8 reads, then a request in the first cycle
    start_case("Q8 reset with reads outstanding");
    env.profile.q8_percent = 100;
    set_latency(5000, 5000);
    env.profile.split_percent = 50;
    set_bags(1, 1, 200, 200);
    env.profile.jobs = 1;
    cycles = 0;
    while (env.reads_outstanding < MaxReads && env.beats_outstanding <= MaxBeats - Q8MaxBeats
           && cycles < 5000) begin
      @(negedge clk);
      cycles++;
    end
    $display("[tb_rob] %0d reads and %0d beats outstanding at reset", env.reads_outstanding,
             env.beats_outstanding);
    if (env.reads_outstanding < MaxReads && env.beats_outstanding <= MaxBeats - Q8MaxBeats) begin
      env.report($sformatf(
                 "only %0d reads and %0d beats outstanding before reset",
                 env.reads_outstanding,
                 env.beats_outstanding
                 ));
    end
    apply_reset();
    set_latency(1, 100);
    env.profile.q8_percent = 60;
    set_bags(1, 3, 0, 10);
    env.profile.jobs = 10;
    expect_first_request();
    end_case();

    run_q8_reset_after_lead();

    $display(
        "[tb_rob] last beat of split rows released with the first part's beat_base %0d times, the second part's %0d times",
        env.q8_lead_tok_first, env.q8_lead_tok_second);
  endtask

  initial begin
    int unsigned cycles;

    passed = 0;
    failed = 0;
    u_if.rst_n = 1'b1;
    u_if.req_valid = 1'b0;
    u_if.req = '0;
    u_if.ar_ready = 1'b0;
    u_if.r_valid = 1'b0;
    u_if.r = '0;
    u_if.rel_ready = 1'b0;
    env = new(u_if);
    #1 u_if.rst_n = 1'b0;
    repeat (4) @(negedge clk);
    u_if.rst_n = 1'b1;

    // Random order, latency and backpressure
    start_case("random traffic");
    set_latency(1, 300);
    env.profile.ar_rate = 80;
    env.profile.r_rate = 80;
    env.profile.rel_rate = 70;
    env.profile.err_percent = 2;
    env.profile.split_percent = 15;
    env.profile.rows_max = 12;
    env.profile.jobs = 60;
    wait_idle();
    end_case();

    // Tokens between reads, empty bags and empty jobs
    start_case("tokens");
    env.profile.latency_max = 60;
    env.profile.rel_rate = 80;
    env.profile.bags_max = 6;
    env.profile.rows_max = 2;
    env.profile.jobs = 150;
    wait_idle();
    end_case();

    // Error responses
    start_case("errors");
    env.profile.latency_max = 100;
    env.profile.err_percent = 25;
    env.profile.jobs = 30;
    wait_idle();
    end_case();

    // Every beat of the buffer reserved by 16-beat reads
    start_case("full buffer");
    set_latency(300, 400);
    env.profile.beats_min = 16;
    env.profile.split_percent = 0;
    set_bags(1, 2, 20, 30);
    env.profile.jobs = 8;
    wait_idle();
    if (env.max_beats != MaxBeats) begin
      env.report($sformatf("peak of %0d beats outstanding, expected %0d", env.max_beats, MaxBeats));
    end
    end_case();

    // Every tag in use, several times round
    start_case("tag wrap");
    set_latency(300, 400);
    env.profile.beats_max = 4;
    env.profile.split_percent = 0;
    set_bags(1, 2, 30, 40);
    env.profile.jobs = 12;
    env.profile.rel_rate = 90;
    wait_idle();
    if (env.max_reads != MaxReads || env.ar_count <= 2 * MaxReads) begin
      env.report($sformatf(
                 "peak of %0d reads outstanding and %0d reads, expected %0d and over %0d",
                 env.max_reads,
                 env.ar_count,
                 MaxReads,
                 2 * MaxReads
                 ));
    end
    end_case();

    // Heavy backpressure on release
    start_case("release backpressure");
    env.profile.latency_max = 20;
    env.profile.rel_rate = 10;
    env.profile.jobs = 20;
    wait_idle();
    end_case();

    // Returned data and tokens leave one per cycle
    start_case("release without bubbles");
    env.profile.latency_max = 20;
    env.profile.rel_rate = 0;
    env.profile.split_percent = 50;
    env.profile.beats_max = 6;
    env.profile.bags_max = 3;
    env.profile.rows_max = 4;
    env.profile.jobs = 5;
    expect_release_without_gaps("entries");
    end_case();

    // One read issued and one beat returned per cycle
    start_case("single-beat rate");
    set_latency(8, 8);
    env.profile.beats_min = 1;
    env.profile.beats_max = 1;
    env.profile.split_percent = 0;
    set_bags(1, 1, 300, 400);
    env.profile.jobs = 3;
    wait_idle();
    expect_ratio("reads issued", env.ar_count, env.first_ar, env.last_ar, 95);
    expect_ratio("beats returned", env.r_beats, env.first_r, env.last_r, 95);
    end_case();

    start_case("row rate");
    set_latency(150, 300);
    env.profile.beats_max = 4;
    env.profile.split_percent = 0;
    set_bags(2, 4, 60, 100);
    env.profile.jobs = 6;
    wait_idle();
    expect_ratio("beats returned", env.r_beats, env.first_r, env.last_r, 90);
    expect_ratio("entries released", env.rel_count, env.first_rel, env.last_rel, 90);
    end_case();

    // Reset with every tag outstanding, then a request in the first cycle
    start_case("reset with 128 reads outstanding");
    set_latency(5000, 5000);
    env.profile.beats_max = 4;
    env.profile.split_percent = 0;
    set_bags(1, 1, 200, 200);
    env.profile.jobs = 1;
    cycles = 0;
    while (env.reads_outstanding < MaxReads && cycles < 5000) begin
      @(negedge clk);
      cycles++;
    end
    $display("[tb_rob] %0d reads outstanding at reset", env.reads_outstanding);
    if (env.reads_outstanding != MaxReads) begin
      env.report($sformatf("only %0d reads outstanding before reset", env.reads_outstanding));
    end
    apply_reset();
    set_latency(1, 100);
    set_bags(1, 3, 0, 10);
    env.profile.jobs = 10;
    expect_first_request();
    end_case();

    // Counterexample MEMORY_RESET of the reorder buffer model: a one-beat
    // read is outstanding at reset, and memory is reset with the engine
    start_case("one-beat read across reset");
    set_latency(40, 40);
    env.profile.beats_min = 1;
    env.profile.beats_max = 1;
    env.profile.split_percent = 0;
    set_bags(1, 1, 1, 1);
    env.profile.jobs = 1;
    cycles = 0;
    while (env.reads_issued == 0 && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    repeat (5) @(negedge clk);
    if (env.reads_outstanding != 1) begin
      env.report($sformatf("%0d reads outstanding before reset, expected 1", env.reads_outstanding
                 ));
    end
    apply_reset();
    set_latency(1, 4);
    expect_first_request();
    end_case();

    if (Cfg.quant) begin
      run_q8_cases();
    end

    $display("[tb_rob] %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("[tb_rob] %0d cases failed", failed);
    end
    $finish;
  end

endmodule
