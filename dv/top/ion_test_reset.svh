// Event head across pops and resets, and resets of one to three cycles

    // Read an empty event queue: no event counted or flagged, and EVENT_HEAD zero
    task check_head_empty(string what);
      logic [31:0] count;
      logic [31:0] head;
      logic [31:0] status;
      drv.read(RegEventCount, count);
      drv.read(RegEventHead, head);
      drv.read(RegStatus, status);
      ion_log::check(count == 0, $sformatf("%s: EVENT_COUNT reads %0d, expected an empty queue",
                                           what, count));
      ion_log::check(head == 0, $sformatf(
                     "%s: EVENT_HEAD reads 0x%08h with the queue empty, expected 0x00000000", what,
                     head));
      ion_log::check(!status[1], $sformatf("%s: STATUS reads 0x%08h with the queue empty", what,
                                           status));
      $display("[%0d] %s: EVENT_HEAD 0x%08h, EVENT_COUNT %0d", sys.cycle, what, head, count);
    endtask

    // Pop every queued event, reading the head before and the count after each pop, then pop the
    // empty queue once more
    task pop_all_events(int unsigned want, string what);
      logic [31:0] count;
      logic [31:0] head;
      int unsigned queued;
      drv.read(RegEventCount, count);
      ion_log::check(count == want, $sformatf("%s: EVENT_COUNT reads %0d, expected %0d", what,
                                              count, want));
      queued = count[6:0];
      $display("[%0d] %s: popping %0d events", sys.cycle, what, queued);
      for (int unsigned left = queued; left > 0; left--) begin
        drv.read(RegEventHead, head);
        ion_log::check(head[31], $sformatf("%s: EVENT_HEAD reads 0x%08h with %0d events queued",
                                           what, head, left));
        if (head[31]) sb.note_event(head[29:24], head[15:0]);
        drv.write(RegEventPop, 1);
        drv.read(RegEventCount, count);
        ion_log::check(count == left - 1, $sformatf(
                       "%s: EVENT_COUNT reads %0d after a pop of %0d events", what, count, left));
      end
      check_head_empty($sformatf("%s, after %0d pops", what, queued));
      drv.write(RegEventPop, 1);
      check_head_empty($sformatf("%s, after a pop of the empty queue", what));
    endtask

    // Commit new versions of distinct tables, counting the active versions that they replace
    task commit_again(ion_version tabs[$], ref int unsigned events_due);
      logic [63:0] mask;
      mask = 0;
      foreach (tabs[i]) begin
        if (sb.active_version(tabs[i].table_id) != null) events_due++;
        stage(like_version(tabs[i]));
        mask[tabs[i].table_id] = 1;
      end
      commit(mask);
      $display("[%0d] committed mask 0x%016h, %0d retire events due", sys.cycle, mask, events_due);
    endtask

    // Wait for every posted job and for idle with no commit pending, leaving the events queued
    task wait_idle_keep_events();
      logic [31:0] data;
      sb.last_progress = sys.cycle;
      while (!sb.all_done()) begin
        repeat (100) @(posedge sys.clk);
        if (sys.cycle - sb.last_progress > progress_limit) begin
          report_stall();
          $fatal(1, "no progress for %0d cycles with %0d jobs open", progress_limit,
                 sb.jobs.size() - sb.jobs_done);
        end
      end
      drv.poll(RegStatus, 32'h5, 32'h4, 100000, data);
      repeat (200) @(posedge sys.clk);
    endtask

    // Post jobs of every mode on both rings, then wait until rows are being read
    task post_event_jobs(ion_version tabs[$]);
      longint unsigned start;
      foreach (tabs[i]) begin
        ion_job_desc d;
        d = place_job(fixed_job_stim(tabs[i].rows, i % 3, i % 2, 3, rng.range(20, 120)),
                      tabs[i].table_id, tabs[i].dim);
        post(i % 2, d);
      end
      start = sys.cycle;
      while (axi.row_reads_out == 0 && sys.cycle - start < 20000) @(posedge sys.clk);
      ion_log::check(axi.row_reads_out != 0, "no row read issued for the posted jobs");
    endtask

    // EVENT_HEAD reads zero whenever the queue is empty: after each reset, in the first cycle
    // too, after the last pop and after a pop of the empty queue
    task test_event_head();
      ion_version tabs[$];
      ion_version first[$];
      ion_version spare[$];
      int unsigned events_due;
      logic [31:0] data;
      events_due = 0;

      // The first reset's first-cycle read of EVENT_HEAD has been made by run()
      check_head_empty("after the first reset");
      drv.write(RegEventPop, 1);
      check_head_empty("after a pop of the empty queue after the first reset");
      check_reset_values();

      // One retired version, popped
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 2);
      setup_ring(1, 3, 1);
      for (int t = 0; t < 4; t++) tabs.push_back(random_version(40 + 7 * t));
      spare.push_back(random_version(63));
      commit_list({tabs, spare});
      check_head_empty("after a commit of new tables");
      first.push_back(tabs[0]);
      commit_again(first, events_due);
      wait_idle_keep_events();
      pop_all_events(events_due, "one retire event");

      // Versions retired by commits while jobs hold them, and by commits of idle tables
      events_due = 0;
      post_event_jobs(tabs);
      commit_again(tabs, events_due);
      commit_again(tabs, events_due);
      wait_idle_keep_events();
      pop_all_events(events_due, "retire events of held and idle versions");
      wait_done();
      sb.final_checks(1);

      // Reset in mid-traffic once commits of the busy tables and of a table that no job reads
      // have queued events
      start_service();
      start_posting(16, tabs, 0);
      repeat (rng.range(2000, 5000)) @(posedge sys.clk);
      stop_posting_wait();
      stop_service();
      events_due = 0;
      commit_again({tabs, spare}, events_due);
      repeat (rng.range(200, 2000)) @(posedge sys.clk);
      drv.read(RegEventCount, data);
      $display("[%0d] reset in mid-traffic with %0d events queued, %0d row reads outstanding",
               sys.cycle, data, axi.row_reads_out);
      ion_log::check(data != 0, "no event queued before the reset");
      reset_dut(rng.range(1, 4), 1, RegEventHead, 32'h0);
      check_head_empty("after a reset with events queued");
      drv.write(RegEventPop, 1);
      check_head_empty("after a pop of the empty queue after the reset");
      check_reset_values();

      // Events after the reset, in a table numbered like one that had events before
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 2);
      setup_ring(1, 3, 1);
      tabs.delete();
      for (int t = 0; t < 3; t++) tabs.push_back(random_version(40 + 5 * t));
      commit_list(tabs);
      events_due = 0;
      post_event_jobs(tabs);
      commit_again(tabs, events_due);
      wait_idle_keep_events();
      pop_all_events(events_due, "retire events after the reset");
      wait_done();
      sb.final_checks(1);
    endtask

    // Tables of the short reset rounds: bfloat16, and Q8 in build Q
    ion_version short_tabs[$];

    // Rings and tables after a reset
    task short_reset_setup();
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 2);
      setup_ring(1, 3, 1);
      short_tabs.delete();
      for (int fmt = 0; fmt < (build_q ? 2 : 1); fmt++) begin
        int unsigned dim;
        dim = 16 * rng.range(4, 16);
        short_tabs.push_back(make_version(10 + fmt, dim, 3000,
                                          (min_stride_beats(dim, fmt) + rng.range(0, 1)) * 32, 112,
                                          136, rng.percent(50) ? 4096 - 32 * rng.range(1, 8) : 0,
                                          fmt));
      end
      commit_list(short_tabs);
    endtask

    // Assert reset over exactly edges clock edges, falling with an edge or between two, and
    // release it just after an edge with a register read in the first cycle
    task short_reset(int unsigned edges, bit aligned);
      int unsigned delay;
      @(posedge sys.clk);
      if (aligned) begin
        sys.rst_n <= 0;
      end else begin
        delay = rng.range(1, 9);
        #(delay);
        sys.rst_n = 0;
      end
      reg_vif.req <= '0;
      repeat (edges - 1) @(posedge sys.clk);
      forget_run();
      first_cycle_access();
    endtask

    // Resets of one, two and three cycles, falling with an edge and between edges, each while
    // weighted-sum jobs stream rows through the multipliers, then a job checked after each;
    // +reset_cycles=N keeps the resets of N cycles alone
    task test_short_reset();
      longint unsigned start;
      longint unsigned last_take;
      int unsigned only_edges;
      if (!$value$plusargs("reset_cycles=%d", only_edges)) only_edges = 0;
      if (!probes) begin
        ion_log::fail("test short_reset needs the accumulator probe");
        return;
      end
      check_reset_values();
      short_reset_setup();
      for (int unsigned edges = 1; edges <= 3; edges++) begin
        if (only_edges != 0 && edges != only_edges) continue;
        for (int aligned = 1; aligned >= 0; aligned--) begin
          for (int f = 0; f < (build_q ? 2 : 1); f++) begin
            ion_version v;
            ion_job_desc d;
            string fall;
            string format;
            string what;
            v = short_tabs[f];
            if (aligned) fall = "at a clock edge";
            else fall = "between clock edges";
            if (v.fmt == 1) format = "Q8";
            else format = "bfloat16";
            what = $sformatf("%0d-cycle reset falling %s, %s table of D %0d", edges, fall, format,
                             v.dim);

            // Weighted-sum jobs of long bags on both rings
            for (int n = 0; n < 4; n++) begin
              d = place_job(fixed_job_stim(v.rows, 1, n % 2, 3, rng.range(150, 300)), v.table_id,
                            v.dim);
              post(n % 2, d);
            end

            // Reset one to three cycles after the accumulator takes a group of weighted rows
            start = sys.cycle;
            do @(posedge sys.clk); while (!sys.accum_take && sys.cycle - start < 100000);
            ion_log::check(sys.accum_take, {what, ": the accumulator took no row"});
            last_take = sys.cycle;
            repeat (rng.range(0, 2)) @(posedge sys.clk);
            $display("[%0d] %s, a group taken in cycle %0d, %0d row reads outstanding",
                     sys.cycle, what, last_take, axi.row_reads_out);
            short_reset(edges, aligned);

            // Weighted-sum jobs in both output formats and one of another mode, checked
            short_reset_setup();
            v = short_tabs[f];
            start_service();
            for (int n = 0; n < 3; n++) begin
              d = place_job(fixed_job_stim(v.rows, (n < 2) ? 1 : 2 * rng.range(0, 1), n % 2, 3,
                                           rng.range(1, 60)), v.table_id, v.dim);
              post(n % 2, d);
            end
            wait_done();
            sb.final_checks(1);
            $display("[%0d] %s: jobs after the reset checked", sys.cycle, what);
          end
        end
      end
    endtask
