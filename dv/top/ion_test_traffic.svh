// Traffic tests with commits, ring changes and errors

    // Traffic state
    int unsigned traffic_cycles;
    ion_rng ops_rng;
    int traffic_tables[$];
    int unsigned table_dim[64];
    int unsigned table_stride[64];
    int unsigned table_rows[64];
    int unsigned traffic_posted;
    int unsigned ring_jobs[8];
    bit weight_err_due;
    int unsigned records_read[8];
    int unsigned ring_area[8];
    bit ring_op_busy[8];
    int posting_ring = -1;
    bit traffic_stop;
    int unsigned traffic_threads;
    bit refused_busy;
    addr_t desc_err_at[8][int unsigned];
    addr_t cpl_err_at[8][int unsigned];
    int row_err_table[$];
    int row_err_gen[$];
    addr_t row_err_addr[$];

    // Traffic counts
    int unsigned op_count[string];
    int unsigned err_count[string];
    int unsigned records_checked;
    int unsigned status_count[10];
    int unsigned gen_rule_holds;
    int unsigned tables_removed;
    int unsigned empty_commits;
    int unsigned format_changes;
    int unsigned bag_rows_min = 32'hFFFF_FFFF;
    int unsigned bag_rows_max_seen;
    bit desc_err_ring[8];
    bit cpl_err_ring[8];

    // Read-channel monitor of the utilization passes
    addr_t mon_addr[NumRowIds][$];
    int unsigned mon_len[NumRowIds][$];
    int unsigned mon_sent[NumRowIds];
    addr_t mon_skip_lo;
    addr_t mon_skip_hi;
    longint unsigned mon_other[$];
    longint unsigned mon_ring7[$];
    longint unsigned mon_ring7_idle[$];
    bit mon_on;

    // Ring 7 of the utilization passes, with its own job stream and memory region
    typedef struct {
      string name;
      longint unsigned start;
      longint unsigned finish;
      int unsigned pending;
      int unsigned unfetched;
      int unsigned held;
    } ring7_op_t;
    ring7_op_t ring7_ops[$];
    string ring7_ops_note;
    ion_rng ring7_rng;
    addr_t ring7_free;
    int unsigned ring7_rows;
    int unsigned ring7_posted;
    int unsigned pause_waiting;
    int unsigned drain_waiting;

    function void count_op(string what);
      op_count[what] = op_count.exists(what) ? op_count[what] + 1 : 1;
    endfunction

    function void count_err(string what);
      err_count[what] = err_count.exists(what) ? err_count[what] + 1 : 1;
    endfunction

    // New version of a table in a fresh region, with the table's dimension and stride
    function ion_version traffic_version(int table_id);
      ion_version v;
      int unsigned rows;
      int unsigned fmt;
      // Keep the row count of most versions, so that few indices fall out of range by chance
      rows = (table_rows[table_id] != 0 && rng.percent(75)) ? table_rows[table_id] : rng.range(16, 6000);
      if (table_rows[table_id] == 0) table_rows[table_id] = rows;
      // The bfloat16 stride fits a Q8 row of the same D too, so a commit may change the format
      fmt = pick_fmt();
      v = make_version(table_id, table_dim[table_id], rows, table_stride[table_id], 112, 136,
                       rng.percent(30) ? 4096 - 32 * rng.range(1, 8) : 0, fmt);

      // Give a few rows of some versions a read error
      if (rng.percent(60)) begin
        repeat (rng.range(2, 6)) begin
          addr_t a;
          a = v.base + addr_t'(rng.range(0, rows - 1)) * addr_t'(v.stride) +
              32 * rng.range(0, v.read_beats() - 1);
          errs.add(KindRow, a, a + 32, rng.percent(50) ? RespSlvErr : RespDecErr);
          row_err_table.push_back(table_id);
          row_err_gen.push_back(v.gen);
          row_err_addr.push_back(a);
          count_err("row");
        end
      end
      return v;
    endfunction

    // Drop the row errors of popped versions, so that long runs stay fast
    function void drop_retired_errors();
      for (int i = row_err_addr.size() - 1; i >= 0; i--) begin
        if (sb.event_seen.exists(row_err_table[i]) &&
            sb.event_seen[row_err_table[i]].exists(row_err_gen[i])) begin
          errs.remove(KindRow, row_err_addr[i]);
          row_err_table.delete(i);
          row_err_gen.delete(i);
          row_err_addr.delete(i);
        end
      end
    endfunction

    // A host must not reuse a generation whose retire event it has not popped
    function bit gen_reuse_blocked(int table_id);
      int unsigned next_gen;
      int g;
      next_gen = (sb.requested_gen[table_id] + 1) & 16'hFFFF;
      if (!sb.versions.exists(table_id) || !sb.versions[table_id].first(g)) return 0;
      do begin
        bit popped;
        popped = sb.event_seen.exists(table_id) && sb.event_seen[table_id].exists(g);
        if (sb.versions[table_id][g].valid && (g & 16'hFFFF) == next_gen && !popped) return 1;
      end while (sb.versions[table_id].next(g));
      return 0;
    endfunction

    // Read the completion records that RING_CPL_IDX has released, as a host does
    function void read_records();
      for (int r = 0; r < 8; r++) begin
        int unsigned ready;
        if (!ring_used[r]) continue;
        ready = (sb.last_cpl_idx[r] - records_read[r]) & 16'hFFFF;
        repeat (ready) begin
          int unsigned j;
          beat_t beat;
          ion_job_rec rec;
          j = records_read[r];
          beat = mem.read_beat(ring_cpl[r] + (j % ring_size[r]) * 32);
          if (!sb.by_ring[r].exists(j) || !sb.by_ring[r][j].done) begin
            ion_log::fail($sformatf("ring %0d: completion index passed %0d before its record was written",
                                    r, j));
          end else begin
            rec = sb.by_ring[r][j];
            ion_log::check(beat[127:0] == {rec.record[3], rec.record[2], rec.record[1],
                                           rec.record[0]} && beat[127:96] == {13'b0, 3'(r), 16'(j)},
                           $sformatf("ring %0d index %0d: record in memory 0x%032h, written 0x%08h %08h %08h %08h",
                                     r, j, beat[127:0], rec.record[3], rec.record[2],
                                     rec.record[1], rec.record[0]));
            records_checked++;
            for (int b = 0; b < 10; b++) if (rec.record[0][b]) status_count[b]++;
          end

          // Remove the injected errors of the slot, which is free again
          if (desc_err_at[r].exists(j)) begin
            errs.remove(KindDesc, desc_err_at[r][j]);
            desc_err_at[r].delete(j);
          end
          if (cpl_err_at[r].exists(j)) begin
            errs.remove(KindWrite, cpl_err_at[r][j]);
            cpl_err_at[r].delete(j);
          end
          records_read[r]++;
        end
      end
    endfunction

    // Error on the metadata beat that holds an address
    function void meta_error(addr_t a, int r, string what);
      errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32,
               rng.percent(50) ? RespSlvErr : RespDecErr);
      $display("[%0d] ring %0d index %0d: %s read error at 0x%012h", sys.cycle, r, prod[r], what, a);
    endfunction

    // Build one random job for ring r, with errors at a low rate
    function void traffic_job(int r, int table_id, bit big);
      ion_job_stim js;
      ion_job_desc d;
      ion_version v;
      ion_version cands[$];
      addr_t slot;
      int due;
      v = sb.active_version(table_id);
      js = new_job_stim((v != null && v.valid) ? v.rows : 100);
      js.srandom(rng.next());
      js.bad_index_pct = rng.percent(10) ? 1 : 0;
      js.long_bag_pct = rng.percent(3) ? 20 : 0;
      js.bad_offsets_pct = 3;
      js.max_bags = rng.percent(20) ? 1 : job_bags_max;
      if (!js.randomize()) ion_log::fail("job randomize failed");
      if (big) begin
        js.num_bags = 2;
        js.post_randomize();
        js.bag_rows[1] = MaxBag;
        js.bag_rows[0] = 0;
        js.num_indices = MaxBag;
        js.offsets[1] = js.offsets[0];
        js.offsets[2] = js.offsets[0] + MaxBag;
        js.indices = new[MaxBag];
        js.weights = new[MaxBag];
        foreach (js.indices[i]) begin
          js.indices[i] = rng.range(0, js.table_rows - 1);
          js.weights[i] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
        end
      end
      foreach (js.bag_rows[b]) begin
        if (js.bag_rows[b] < bag_rows_min) bag_rows_min = js.bag_rows[b];
        if (js.bag_rows[b] > bag_rows_max_seen && js.bag_rows[b] <= MaxBag) begin
          bag_rows_max_seen = js.bag_rows[b];
        end
      end
      d = place_job(js, table_id, table_dim[table_id]);
      if (!big && rng.percent(2)) d.mode = 3;
      if (js.long_bag_pct != 0) begin
        string rows;
        rows = "";
        foreach (js.bag_rows[b]) rows = {rows, $sformatf(" %0d", js.bag_rows[b])};
        $display("[%0d] ring %0d index %0d: bags of%s rows, index array at 0x%012h", sys.cycle, r,
                 prod[r], rows, d.index_addr);
      end

      // Inject one error kind in every 16 jobs, in turn
      due = big ? -1 : int'(traffic_posted % 16);
      if (!big) traffic_posted++;
      if (due == 3) begin
        meta_error(d.offsets_addr + 4 * rng.range(0, js.num_bags), r, "offsets");
        count_err("offsets");
      end
      if (due == 5 && js.num_indices > 0) begin
        meta_error(d.index_addr + 4 * rng.range(0, js.num_indices - 1), r, "index");
        count_err("index");
      end
      if (due == 7) weight_err_due = 1;
      if (weight_err_due && !big && d.mode == 1 && js.num_indices > 0) begin
        meta_error(d.weight_addr + 2 * rng.range(0, js.num_indices - 1), r, "weight");
        count_err("weight");
        weight_err_due = 0;
      end
      if (due == 9 && js.num_bags > 0) begin
        addr_t a;
        a = d.out_addr + addr_t'(rng.range(0, js.num_bags - 1)) * d.out_stride;
        errs.add(KindWrite, a, a + 32, rng.percent(50) ? RespSlvErr : RespDecErr);
        count_err("output");
      end

      // Descriptor and completion errors, removed once the host has read the record
      slot = ring_desc[r] + (prod[r] % ring_size[r]) * 64;
      if (due == 11) begin
        errs.add(KindDesc, slot, slot + 64, rng.percent(50) ? RespSlvErr : RespDecErr);
        desc_err_at[r][prod[r]] = slot;
        desc_err_ring[r] = 1;
        count_err("descriptor");
      end
      if (due == 13) begin
        addr_t c;
        c = ring_cpl[r] + (prod[r] % ring_size[r]) * 32;
        errs.add(KindWrite, c, c + 32, rng.percent(50) ? RespSlvErr : RespDecErr);
        cpl_err_at[r][prod[r]] = c;
        cpl_err_ring[r] = 1;
        count_err("completion");
      end
      d.store(mem, slot, rng.next());
      candidates(table_id, cands);
      void'(sb.add_job(r, prod[r], errs, cands, 0));
      prod[r]++;
      ring_jobs[r]++;
    endfunction

    // Keep every open ring supplied with jobs
    task traffic_poster(int unsigned depth);
      traffic_threads++;
      while (!traffic_stop) begin
        int open[$];
        int r;
        read_records();
        for (int q = 0; q < 8; q++) begin
          if (ring_used[q] && !ring_closed[q] && prod[q] - records_read[q] < ring_size[q] &&
              prod[q] - sb.next_cpl[q] < depth) open.push_back(q);
        end
        if (open.size() == 0) begin
          repeat (20) @(posedge sys.clk);
          continue;
        end
        r = open[rng.range(0, open.size() - 1)];
        posting_ring = r;
        traffic_job(r, traffic_tables[rng.range(0, traffic_tables.size() - 1)], 0);
        if (rng.percent(70)) doorbell(r);
        if (rng.percent(20)) begin
          for (int q = 0; q < 8; q++) begin
            if (!ring_used[q] || ring_closed[q]) continue;
            posting_ring = q;
            doorbell(q);
          end
        end
        posting_ring = -1;
        if (sb.jobs.size() % 50 == 0) begin
          $display("[%0d] posted %0d jobs, %0d completed, %0d commits", sys.cycle, sb.jobs.size(),
                   sb.jobs_done, commits_posted);
        end
      end
      traffic_threads--;
    endtask

    // Commit random table masks, on average well within every 2,000 cycles
    task traffic_commits();
      traffic_threads++;
      while (!traffic_stop) begin
        logic [63:0] mask;
        repeat (rng.range(100, 2000)) @(posedge sys.clk);
        if (traffic_stop) break;
        drop_retired_errors();
        mask = 0;
        if (rng.percent(5)) begin
          empty_commits++;
        end else begin
          foreach (traffic_tables[i]) begin
            int t;
            ion_version active;
            t = traffic_tables[i];
            if (!rng.percent(40)) continue;
            if (gen_reuse_blocked(t)) begin
              gen_rule_holds++;
              continue;
            end
            active = sb.active_version(t);
            if (active != null && active.valid && rng.percent(5)) begin
              ion_version gone;
              gone = new();
              gone.table_id = t;
              gone.gen = sb.requested_gen[t] + 1;
              gone.valid = 0;
              gone.dim = table_dim[t];
              gone.stride = table_stride[t];

              // Remove the table by an invalid staging write or by no staging write
              if (rng.percent(50)) stage(gone);
              else pending_version[t] = gone;
              tables_removed++;
            end else begin
              ion_version next;
              next = traffic_version(t);
              if (active != null && active.valid && active.fmt != next.fmt) format_changes++;
              stage(next);
            end
            mask[t] = 1;
          end
        end
        commit(mask);
      end
      traffic_threads--;
    endtask

    // Take a ring out of posting once no post to it is under way
    task close_ring(int r);
      ring_closed[r] = 1;
      while (posting_ring == r) @(posedge sys.clk);
      if (rung[r] != prod[r]) doorbell(r);
    endtask

    task traffic_pause(int r, int unsigned hold);
      logic [31:0] cons_a;
      logic [31:0] cons_b;
      logic [31:0] data;
      drv.write(ring_reg(r, RingCtrl), 32'h3);
      repeat (1000) @(posedge sys.clk);
      drv.read(ring_reg(r, RingCons), cons_a);
      repeat (hold) @(posedge sys.clk);
      drv.read(ring_reg(r, RingCons), cons_b);
      pause_waiting = (rung[r] - cons_b[15:0]) & 16'hFFFF;
      ion_log::check(cons_a[15:0] == cons_b[15:0], $sformatf(
                     "ring %0d consumer index moved from %0d to %0d while paused", r, cons_a[15:0],
                     cons_b[15:0]));
      drv.write(ring_reg(r, RingCtrl), 32'h1);
      count_op("pause");
    endtask

    // Drain a ring; with keep_posting the host goes on posting and ringing while it drains
    task traffic_drain(int r, bit keep_posting = 0);
      logic [31:0] data;
      logic [31:0] cons;
      if (!keep_posting) close_ring(r);
      cause_seen[8+r] = 0;
      drv.write(ring_reg(r, RingCtrl), 32'h5);
      drv.poll(ring_reg(r, RingStatus), 32'h3, 32'h3, 400000, data);
      drv.read(ring_reg(r, RingCons), cons);
      drv.read(ring_reg(r, RingCplIdx), data);
      ion_log::check(data[15:0] == cons[15:0], $sformatf(
                     "ring %0d drained with consumer %0d and completion index %0d", r, cons[15:0],
                     data[15:0]));
      wait_cause(8 + r, $sformatf("drain of ring %0d", r));

      // Check that descriptors rung during the drain stay unfetched until it is cleared
      if (keep_posting) begin
        drain_waiting = (rung[r] - cons[15:0]) & 16'hFFFF;
        drv.read(ring_reg(r, RingCons), data);
        ion_log::check(data[15:0] == cons[15:0], $sformatf(
                       "ring %0d consumer index moved from %0d to %0d while drained", r, cons[15:0],
                       data[15:0]));
      end
      drv.write(ring_reg(r, RingCtrl), 32'h1);
      if (!keep_posting) ring_closed[r] = 0;
      count_op("drain");
    endtask

    task traffic_abort(int r);
      logic [31:0] data;
      logic [31:0] cons;
      close_ring(r);
      cause_seen[8+r] = 0;
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == r && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      drv.write(ring_reg(r, RingCtrl), 32'h9);
      drv.poll(ring_reg(r, RingStatus), 32'h1, 32'h1, 400000, data);
      drv.read(ring_reg(r, RingCons), cons);
      drv.read(ring_reg(r, RingCplIdx), data);
      ion_log::check(data[15:0] == cons[15:0], $sformatf(
                     "ring %0d idle after abort with consumer %0d and completion index %0d", r,
                     cons[15:0], data[15:0]));
      wait_cause(8 + r, $sformatf("abort of ring %0d", r));
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == r && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      drv.write(ring_reg(r, RingCtrl), 32'h1);
      ring_closed[r] = 0;
      count_op("abort");
    endtask

    // Disable an idle ring, give it new areas or a new size, and enable it again
    task traffic_rebase(int r, bit new_areas, int unsigned size_log2);
      logic [31:0] data;
      longint unsigned start;
      close_ring(r);

      // Let every job complete and the host read every record
      start = sys.cycle;
      forever begin
        read_records();
        if (sb.next_cpl[r] == prod[r] && records_read[r] == prod[r]) break;
        repeat (50) @(posedge sys.clk);
        if (sys.cycle - start > 400000) begin
          report_stall();
          $fatal(1, "ring %0d: %0d of %0d jobs completed before its rebase", r, sb.next_cpl[r],
                 prod[r]);
        end
      end

      // Wait for the service to clear a halt of the last completion
      repeat (100) @(posedge sys.clk);
      drv.poll(ring_reg(r, RingStatus), 32'h4, 32'h0, 20000, data);
      drv.write(ring_reg(r, RingCtrl), 32'h0);
      drv.poll(ring_reg(r, RingStatus), 32'h1, 32'h1, 20000, data);

      // Keep the service off the ring while its indices restart
      ring_out(r);
      if (new_areas || (1 << size_log2) > ring_area[r]) begin
        ring_area[r] = 1 << size_log2;
        ring_desc[r] = alloc(ring_area[r] * 64, 64);
        ring_cpl[r] = alloc(ring_area[r] * 32, 32);
        drv.write(ring_reg(r, RingDescLo), ring_desc[r][31:0]);
        drv.write(ring_reg(r, RingDescHi), ring_desc[r][47:32]);
        drv.write(ring_reg(r, RingCplLo), ring_cpl[r][31:0]);
        drv.write(ring_reg(r, RingCplHi), ring_cpl[r][47:32]);
      end
      drv.write(ring_reg(r, RingSize), size_log2);
      ring_size[r] = 1 << size_log2;

      // Check the new setting and the indices
      drv.read(ring_reg(r, RingSize), data);
      ion_log::check(data == size_log2, $sformatf("RING_SIZE of disabled ring %0d reads 0x%08h, wrote %0d",
                                                  r, data, size_log2));
      drv.read(ring_reg(r, RingDescLo), data);
      ion_log::check(data == ring_desc[r][31:0], $sformatf("RING_DESC_LO of ring %0d reads 0x%08h",
                                                           r, data));
      drv.read(ring_reg(r, RingCplLo), data);
      ion_log::check(data == ring_cpl[r][31:0], $sformatf("RING_CPL_LO of ring %0d reads 0x%08h",
                                                          r, data));
      foreach (ring_idx_regs[i]) begin
        drv.read(ring_reg(r, ring_idx_regs[i]), data);
        ion_log::check(data == 0, $sformatf("ring %0d index register 0x%02h reads 0x%08h after a rebase",
                                            r, ring_idx_regs[i], data));
      end
      drv.read(ring_reg(r, RingStatus), data);
      ion_log::check(!data[5], $sformatf("ring %0d rebase while disabled and idle was refused: 0x%08h",
                                         r, data));
      prod[r] = 0;
      rung[r] = 0;
      records_read[r] = 0;
      sb.set_ring(r, ring_desc[r], ring_size[r], ring_cpl[r]);
      ring_used[r] = 1;
      drv.write(ring_reg(r, RingCtrl), 32'h1);
      ring_closed[r] = 0;
      count_op(new_areas ? "rebase" : "resize");
    endtask

    // A rebase of an enabled ring is refused and leaves the ring as it was
    task traffic_refused(int r);
      logic [31:0] old_size;
      logic [31:0] old_cpl;
      logic [31:0] data;
      drv.read(ring_reg(r, RingSize), old_size);
      drv.read(ring_reg(r, RingCplLo), old_cpl);
      drv.write(ring_reg(r, RingSize), old_size ^ 32'h1);
      drv.write(ring_reg(r, RingCplLo), old_cpl + 32'h2000);
      drv.read(ring_reg(r, RingSize), data);
      ion_log::check(data == old_size, $sformatf("RING_SIZE of enabled ring %0d changed to 0x%08h",
                                                 r, data));
      drv.read(ring_reg(r, RingCplLo), data);
      ion_log::check(data == old_cpl, $sformatf("RING_CPL_LO of enabled ring %0d changed to 0x%08h",
                                                r, data));
      drv.read(ring_reg(r, RingStatus), data);
      ion_log::check(data[5], $sformatf("RING_STATUS of ring %0d 0x%08h after a refused rebase", r,
                                        data));
      drv.read(RegError, data);
      ion_log::check(data == 32'h8, $sformatf("ERROR 0x%08h after a refused rebase", data));
      drv.write(ring_reg(r, RingStatus), 32'h20);
      drv.write(RegError, 32'h8);
      count_op("refused rebase");
    endtask

    // Change random rings at random times, never more than one ring per thread
    task traffic_ops();
      traffic_threads++;
      while (!traffic_stop) begin
        int r;
        int unsigned pick;
        repeat (ops_rng.range(200, 1500)) @(posedge sys.clk);
        if (traffic_stop) break;
        do r = ops_rng.range(0, 7); while (ring_op_busy[r]);
        ring_op_busy[r] = 1;
        pick = ops_rng.range(0, 99);
        $display("[%0d] ring %0d: %s", sys.cycle, r, pick < 22 ? "pause" : pick < 37 ? "drain" :
                 pick < 55 ? "abort" : pick < 65 ? "rebase" : pick < 75 ? "resize" :
                 pick < 93 || refused_busy ? "reweight" : "refused rebase");
        if (pick < 22) traffic_pause(r, ops_rng.range(200, 4000));
        else if (pick < 37) traffic_drain(r);
        else if (pick < 55) traffic_abort(r);
        else if (pick < 65) traffic_rebase(r, 1, $clog2(ring_size[r]));
        else if (pick < 75) traffic_rebase(r, 0, ops_rng.range(1, 6));
        else if (pick < 93 || refused_busy) begin
          int unsigned w;
          w = ops_rng.range(0, 15);
          drv.write(ring_reg(r, RingWeight), w);
          ring_weight[r] = w;
          count_op("reweight");
        end else begin
          refused_busy = 1;
          traffic_refused(r);
          refused_busy = 0;
        end
        ring_op_busy[r] = 0;
      end
      traffic_threads--;
    endtask

    // Wait until every posted job has completed
    task wait_jobs();
      sb.last_progress = sys.cycle;
      while (!sb.all_done()) begin
        repeat (100) @(posedge sys.clk);
        read_records();
        if (sys.cycle - sb.last_progress > progress_limit) begin
          report_stall();
          $fatal(1, "no progress for %0d cycles with %0d jobs open", progress_limit,
                 sb.jobs.size() - sb.jobs_done);
        end
      end
    endtask

    // Drain every ring, wait for every job and retire every version
    task traffic_finish();
      logic [31:0] data;
      logic [63:0] mask;
      int unsigned events;
      traffic_stop = 1;
      while (traffic_threads != 0) @(posedge sys.clk);
      $display("[%0d] traffic stopped: %0d jobs posted, %0d completed", sys.cycle, sb.jobs.size(),
               sb.jobs_done);
      for (int r = 0; r < 8; r++) if (ring_used[r] && rung[r] != prod[r]) doorbell(r);
      wait_jobs();

      // Drain every ring once its jobs are done, and note halts that the service left
      repeat (500) @(posedge sys.clk);
      for (int r = 0; r < 8; r++) if (ring_used[r]) drv.write(ring_reg(r, RingCtrl), 32'h5);
      for (int r = 0; r < 8; r++) begin
        if (ring_used[r]) drv.poll(ring_reg(r, RingStatus), 32'h3, 32'h3, 100000, data);
      end
      $display("[%0d] every ring drained", sys.cycle);
      wait_done();
      for (int r = 0; r < 8; r++) begin
        drv.read(ring_reg(r, RingStatus), data);
        halt_status[r] |= data & 32'h1C;
        if (data[2]) drv.write(ring_reg(r, RingStatus), 32'h1C);
      end
      read_records();
      for (int r = 0; r < 8; r++) begin
        ion_log::check(records_read[r] == prod[r], $sformatf(
                       "ring %0d: host read %0d records of %0d jobs", r, records_read[r], prod[r]));
      end

      // Remove every table, so that every version retires
      mask = 0;
      foreach (traffic_tables[i]) begin
        ion_version gone;
        int t;
        t = traffic_tables[i];
        gone = new();
        gone.table_id = t;
        gone.gen = sb.requested_gen[t] + 1;
        gone.valid = 0;
        pending_version[t] = gone;
        mask[t] = 1;
      end
      commit(mask);
      repeat (200) @(posedge sys.clk);
      drain_events();
      drv.read(RegEventCount, data);
      ion_log::check(data == 0, $sformatf("EVENT_COUNT 0x%08h after every event was popped", data));
      drv.read(RegStatus, data);
      ion_log::check(data == 32'h4, $sformatf("STATUS 0x%08h at the end", data));
      drv.read(RegError, data);
      ion_log::check(data == 0, $sformatf("ERROR 0x%08h at the end", data));
      ion_log::check(axi.row_reads_out == 0, $sformatf("%0d row reads still in memory at the end",
                                                      axi.row_reads_out));
      sb.final_checks(1);
      events = 0;
      foreach (sb.event_seen[t]) events += sb.event_seen[t].size();
      $display("[%0d] %0d retire events popped, every version retired", sys.cycle, events);
    endtask

    // Full random traffic on eight rings with commits, ring changes and errors
    task test_traffic();
      longint unsigned start;
      longint unsigned commit_cycles;
      int unsigned row_beats;
      logic [63:0] mask;
      ion_version first;
      string summary;
      if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 100000;
      expect_halts = 1;
      expect_error_causes = 1;
      ops_rng = new(seed * 13 + 7);
      irq_enable = rng.next() & 32'h03FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);

      // Rings of random size and weight
      for (int r = 0; r < 8; r++) begin
        setup_ring(r, rng.range(2, 6), rng.range(0, 15));
        ring_area[r] = ring_size[r];
      end

      // Tables of random shape
      mask = 0;
      for (int i = 0; i < 6; i++) begin
        ion_table_stim ts;
        int t;
        t = (i * 11 + 3) % 64;
        ts = new();
        ts.srandom(rng.next());
        if (!ts.randomize()) ion_log::fail("table randomize failed");
        table_dim[t] = ts.dim_beats * 16;
        table_stride[t] = (ts.dim_beats + ts.extra_beats) * 32;
        traffic_tables.push_back(t);
        stage(traffic_version(t));
        mask[t] = 1;
      end
      commit(mask);
      start_service();

      // One job with an empty bag and a bag of the largest size, on the narrowest table
      first = null;
      foreach (traffic_tables[i]) begin
        ion_version v;
        v = sb.active_version(traffic_tables[i]);
        if (first == null || v.dim < first.dim) first = v;
      end
      traffic_job(0, first.table_id, 1);
      doorbell(0);

      // Run posting, commits and ring changes together
      start = sys.cycle;
      commits_posted = 0;
      commits_applied = 0;
      traffic_stop = 0;
      fork
        traffic_poster(3);
        traffic_commits();
        traffic_ops();
        traffic_ops();
        traffic_ops();
      join_none
      while (sys.cycle - start < traffic_cycles) begin
        repeat (1000) @(posedge sys.clk);
        if (sys.cycle - sb.last_progress > progress_limit) begin
          report_stall();
          $fatal(1, "no progress for %0d cycles", progress_limit);
        end
      end
      commit_cycles = sys.cycle - start;
      row_beats = 0;
      foreach (axi.row_beat_cycles[i]) begin
        if (axi.row_beat_cycles[i] >= start && axi.row_beat_cycles[i] < sys.cycle) row_beats++;
      end
      traffic_finish();

      // Report what the run covered
      $display("traffic: %0d cycles of traffic, %0d commits posted and %0d applied (one every %0d cycles), %0d empty, %0d table removals, generation rule held %0d table commits back",
               commit_cycles, commits_posted, commits_applied,
               commits_posted == 0 ? 0 : commit_cycles / commits_posted, empty_commits,
               tables_removed, gen_rule_holds);
      summary = "";
      foreach (ring_jobs[r]) summary = {summary, $sformatf(" %0d", ring_jobs[r])};
      $display("traffic: jobs posted on rings 0 to 7:%s, row data in %.1f%% of read-channel cycles while posting",
               summary, 100.0 * row_beats / commit_cycles);
      summary = "";
      foreach (op_count[k]) summary = {summary, $sformatf(" %s %0d,", k, op_count[k])};
      $display("traffic: ring changes:%s", summary);
      summary = "";
      foreach (err_count[k]) summary = {summary, $sformatf(" %s %0d,", k, err_count[k])};
      $display("traffic: errors injected:%s", summary);
      $display("traffic: %0d completion records read back by the host, bags of %0d to %0d rows, %0d jobs whose outcome fits more than one version",
               records_checked, bag_rows_min, bag_rows_max_seen, sb.ambiguous_jobs);
      summary = "";
      for (int b = 0; b < 10; b++) summary = {summary, $sformatf(" %0d", status_count[b])};
      $display("traffic: records with status bits 0 to 9 set:%s", summary);
      summary = "";
      foreach (sb.jobs[k]) begin
        if (sb.jobs[k].also.size() != 0) begin
          summary = {summary, $sformatf(" %03h/%0d", sb.jobs[k].record[0],
                                        sb.jobs[k].out_beats.size())};
        end
      end
      $display("traffic: status and output beats of the jobs that fit more than one version:%s",
               summary);

      // Count the jobs of each table format where Q8 tables take part
      if (q8_pct != 0) begin
        int unsigned q8_jobs;
        int unsigned bf16_jobs;
        q8_jobs = 0;
        bf16_jobs = 0;
        foreach (sb.jobs[k]) begin
          if (sb.jobs[k].chosen == null || sb.jobs[k].chosen.version == null) continue;
          if (sb.jobs[k].chosen.version.fmt == 1) q8_jobs++;
          else bf16_jobs++;
        end
        $display("traffic: %0d jobs read Q8 tables and %0d bfloat16 tables, %0d committed versions changed their table's format",
                 q8_jobs, bf16_jobs, format_changes);
        ion_log::check(q8_jobs > 0 && bf16_jobs > 0 && format_changes > 0, $sformatf(
                       "%0d Q8 jobs, %0d bfloat16 jobs and %0d format changes, expected some of each",
                       q8_jobs, bf16_jobs, format_changes));
      end
      ion_log::check(commits_posted > 0 && commit_cycles / commits_posted <= 2000, $sformatf(
                     "%0d commits in %0d cycles, fewer than one every 2,000", commits_posted,
                     commit_cycles));
      ion_log::check(commits_applied == commits_posted, $sformatf("%0d commits posted, %0d applied",
                                                                  commits_posted, commits_applied));
      ion_log::check(bag_rows_max_seen == MaxBag && bag_rows_min == 0, $sformatf(
                     "bags of %0d to %0d rows, expected 0 to %0d", bag_rows_min, bag_rows_max_seen,
                     MaxBag));
      foreach (err_count[k]) ion_log::check(err_count[k] > 0, {"no error injected of kind ", k});
      ion_log::check(err_count.size() == 7, $sformatf("errors of %0d kinds injected, expected 7",
                                                      err_count.size()));
      ion_log::check(status_count[StIndexRange] > 0 && status_count[StRowReadErr] > 0 &&
                     status_count[StMetaReadErr] > 0 && status_count[StDescReadErr] > 0,
                     "no record reported an index, row read, metadata read or descriptor error");
      for (int r = 0; r < 8; r++) begin
        ion_log::check(halt_status[r][3] == desc_err_ring[r] && halt_status[r][4] == cpl_err_ring[r],
                       $sformatf("ring %0d halt status 0x%02h, descriptor errors %0d, completion errors %0d",
                                 r, halt_status[r], desc_err_ring[r], cpl_err_ring[r]));
      end
    endtask

    // Read-channel monitor; each row beat is matched to its read by ID
    task read_monitor();
      forever begin
        @(posedge sys.clk);
        if (!sys.rst_n) begin
          foreach (mon_addr[id]) begin
            mon_addr[id].delete();
            mon_len[id].delete();
            mon_sent[id] = 0;
          end
          continue;
        end
        if (mem_vif.req.ar_valid && mem_vif.rsp.ar_ready && mem_vif.req.ar.id < NumRowIds) begin
          mon_addr[mem_vif.req.ar.id].push_back(mem_vif.req.ar.addr);
          mon_len[mem_vif.req.ar.id].push_back(mem_vif.req.ar.len);
        end
        if (mem_vif.rsp.r_valid && mem_vif.req.r_ready && mem_vif.rsp.r.id < NumRowIds) begin
          int unsigned id;
          addr_t a;
          id = mem_vif.rsp.r.id;
          if (mon_addr[id].size() == 0) begin
            ion_log::fail($sformatf("row beat on ID %0d with no read outstanding", id));
            continue;
          end
          a = mon_addr[id][0] + 32 * mon_sent[id];
          if (mon_sent[id] == mon_len[id][0]) begin
            void'(mon_addr[id].pop_front());
            void'(mon_len[id].pop_front());
            mon_sent[id] = 0;
          end else begin
            mon_sent[id]++;
          end
          if (mon_on) begin
            if (a < mon_skip_lo || a >= mon_skip_hi) mon_other.push_back(sys.cycle);
            else mon_ring7.push_back(sys.cycle);
          end
        end

        // Note the cycles in which ring 7 holds no posted job that is still to complete
        if (mon_on && prod[7] == sb.next_cpl[7]) mon_ring7_idle.push_back(sys.cycle);
      end
    endtask

    // Make ring 7's next small job from its own random numbers and memory region, so that the
    // n-th job of ring 7 is the same in both passes however many jobs each pass posts
    function ion_job_desc ring7_job(output int unsigned fill);
      ion_rng main_rng;
      addr_t main_free;
      ion_job_stim js;
      ion_job_desc d;
      main_rng = rng;
      main_free = next_free;
      rng = ring7_rng;
      next_free = ring7_free;
      js = new_job_stim(ring7_rows);
      js.srandom(rng.next());
      js.big_bag_pct = 0;
      js.min_bag = 1;
      js.max_bag = 6;
      js.max_bags = 2;
      if (!js.randomize()) ion_log::fail("job randomize failed");
      d = place_job(js, 8, 64);
      fill = rng.next();
      ring7_free = next_free;
      rng = main_rng;
      next_free = main_free;
      return d;
    endfunction

    // Post a job made before the run and ring the doorbell; the caller has checked for room
    task util_post(int r, ion_job_desc d, int unsigned fill);
      ion_version cands[$];
      d.store(mem, ring_desc[r] + (prod[r] % ring_size[r]) * 64, fill);
      candidates(d.table_id, cands);
      void'(sb.add_job(r, prod[r], errs, cands, 0));
      prod[r]++;
      doorbell(r);
    endtask

    // Post a small job on ring 7 whenever it is open and the host has read enough records
    // for a slot to be free, paused or not
    task ring7_poster();
      traffic_threads++;
      while (!traffic_stop) begin
        ion_job_desc d;
        int unsigned fill;
        read_records();
        if (!ring_used[7] || ring_closed[7] || prod[7] - records_read[7] >= ring_size[7]) begin
          repeat (20) @(posedge sys.clk);
          continue;
        end
        posting_ring = 7;
        d = ring7_job(fill);
        util_post(7, d, fill);
        posting_ring = -1;
        ring7_posted++;
      end
      traffic_threads--;
    endtask

    // Note what ring 7 holds as an operation starts: posted jobs whose completion record is
    // not yet written, and how many of their descriptors the engine has not fetched
    task ring7_op_begin(string name);
      ring7_op_t op;
      logic [31:0] cons;
      int unsigned posted;
      int waiting;
      op.name = name;
      op.start = sys.cycle;
      posted = prod[7];
      op.pending = posted - sb.next_cpl[7];
      drv.read(ring_reg(7, RingCons), cons);

      // Indices restart at zero on every rebase, so they never wrap here
      waiting = int'(posted) - int'(cons[15:0]);
      op.unfetched = waiting > 0 ? waiting : 0;
      op.held = 0;
      ring7_ops.push_back(op);
    endtask

    task ring7_op_end(int unsigned held);
      ring7_ops[ring7_ops.size() - 1].finish = sys.cycle;
      ring7_ops[ring7_ops.size() - 1].held = held;
    endtask

    // Pause, drain, rebase and resize ring 7 over and over, while the host goes on posting to
    // it through each pause and drain
    task ring7_cycle();
      int unsigned size_log2;
      traffic_threads++;
      size_log2 = 3;
      while (!traffic_stop) begin
        repeat (ops_rng.range(300, 1200)) @(posedge sys.clk);
        if (traffic_stop) break;
        ring7_op_begin("pause");
        traffic_pause(7, ops_rng.range(300, 1500));
        ring7_op_end(pause_waiting);
        if (traffic_stop) break;
        ring7_op_begin("drain");
        traffic_drain(7, 1);
        ring7_op_end(drain_waiting);
        size_log2 = size_log2 == 3 ? 2 : 3;
        ring7_op_begin(size_log2 == 3 ? "rebase" : "resize");
        traffic_rebase(7, size_log2 == 3, size_log2);
        ring7_op_end(0);
      end
      traffic_threads--;
    endtask

    // Count the cycles of a list that fall in [lo, hi)
    function int unsigned count_in(ref longint unsigned cycles[$], input longint unsigned lo,
                                   input longint unsigned hi);
      count_in = 0;
      foreach (cycles[i]) if (cycles[i] >= lo && cycles[i] < hi) count_in++;
    endfunction

    // One pass of the utilization load on rings 0 to 6 beside a steady stream of small jobs on
    // ring 7, which is either left alone or changed over and over
    task traffic_util_pass(bit change_ring7, output real util_other, output real util_free,
                           output real ring7_share, output string window, output string ring7_note);
      ion_version tabs[$];
      ion_version v7;
      ion_job_desc main_jobs[$];
      int unsigned main_fill[$];
      int unsigned main_next[7];
      int unsigned main_posted;
      logic [63:0] mask;
      logic [31:0] data;
      logic [31:0] cons;
      int unsigned jobs;
      int unsigned lo;
      int unsigned hi;
      int unsigned ring7_beats;
      int unsigned ring7_idle;
      int unsigned ring7_done;
      longint unsigned c_lo;
      longint unsigned c_hi;
      if (!$value$plusargs("util_jobs=%d", jobs)) jobs = 63;
      foreach (records_read[r]) begin
        records_read[r] = 0;
        desc_err_at[r].delete();
        cpl_err_at[r].delete();
      end
      rng = new(seed);
      ops_rng = new(seed * 13 + 7);
      next_free = 48'h0D00_0000_0000;
      mem.clear();
      mem.gen_lo.delete();
      mem.gen_hi.delete();
      mem.gen_seed.delete();
      mem.gen_exp_lo.delete();
      mem.gen_exp_hi.delete();
      axi.reseed(seed * 100 + 1);
      axi.lat_min = 150;
      axi.lat_max = 300;
      axi.ar_stall_pct = 0;
      axi.r_gap_pct = 0;
      axi.aw_stall_pct = 0;
      axi.w_stall_pct = 0;
      axi.interleave_pct = 0;
      irq_enable = 32'h0100_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      for (int r = 0; r < 7; r++) setup_ring(r, 6, 4);
      setup_ring(7, 3, 2);
      ring_area[7] = ring_size[7];
      mask = 0;
      for (int t = 0; t < 4; t++) begin
        ion_version v;
        v = make_version(t, 128, 50000, 256);
        stage(v);
        mask[t] = 1;
        tabs.push_back(v);
      end
      v7 = make_version(8, 64, 3000, 128);
      stage(v7);
      mask[8] = 1;
      commit(mask);
      mon_skip_lo = v7.base;
      mon_skip_hi = v7.base + addr_t'(v7.rows) * v7.stride;
      ring7_rows = v7.rows;
      ring7_rng = new(seed * 17 + 11);
      ring7_free = 48'h0E00_0000_0000;
      ring7_posted = 0;

      // Make every job of rings 0 to 6 before the run, so that both passes get the same stimulus
      for (int n = 0; n < jobs; n++) begin
        ion_job_stim js;
        ion_version v;
        v = tabs[n % 4];
        js = new_job_stim(v.rows);
        js.srandom(rng.next());
        js.empty_bag_pct = 0;
        js.big_bag_pct = 0;
        js.min_bag = 20;
        js.max_bag = 200;
        if (n % 3 == 0) begin
          js.mode = 0;
          js.fmt = 0;
          js.num_bags = 1;
          js.fixed_bag = 20;
          js.post_randomize();
        end else begin
          js.max_bags = 6;
          if (!js.randomize()) ion_log::fail("job randomize failed");
        end
        main_jobs.push_back(place_job(js, v.table_id, v.dim));
        main_fill.push_back(rng.next());
      end

      start_service();
      mon_other.delete();
      mon_ring7.delete();
      mon_ring7_idle.delete();
      ring7_ops.delete();
      mon_on = 1;
      traffic_stop = 0;

      // Feed ring 7 from the start, and change it over and over in the second pass
      fork
        ring7_poster();
      join_none
      if (change_ring7) begin
        fork
          ring7_cycle();
        join_none
      end

      // Hold one job on each of rings 0 to 6 and post the ring's next job once the host has
      // read the last one's record. A deeper backlog would hold ring 7's jobs, which complete
      // in admission order behind it, for most of the pass.
      foreach (main_next[r]) main_next[r] = r;
      main_posted = 0;
      sb.last_progress = sys.cycle;
      while (main_posted < jobs) begin
        read_records();
        for (int r = 0; r < 7; r++) begin
          if (main_next[r] < jobs && records_read[r] == prod[r]) begin
            util_post(r, main_jobs[main_next[r]], main_fill[main_next[r]]);
            main_next[r] += 7;
            main_posted++;
          end
        end
        repeat (20) @(posedge sys.clk);
        if (sys.cycle - sb.last_progress > progress_limit) begin
          report_stall();
          $fatal(1, "rings 0 to 6: no progress for %0d cycles with %0d of %0d jobs posted",
                 progress_limit, main_posted, jobs);
        end
      end

      // Wait for rings 0 to 6, then stop ring 7's threads
      sb.last_progress = sys.cycle;
      for (int r = 0; r < 7; r++) begin
        while (sb.next_cpl[r] != prod[r]) begin
          repeat (100) @(posedge sys.clk);
          if (sys.cycle - sb.last_progress > progress_limit) begin
            report_stall();
            $fatal(1, "ring %0d: no progress for %0d cycles", r, progress_limit);
          end
        end
      end
      traffic_stop = 1;
      while (traffic_threads != 0) @(posedge sys.clk);
      mon_on = 0;

      // Let ring 7 complete every posted job, then drain it and leave it drained
      if (rung[7] != prod[7]) doorbell(7);
      sb.last_progress = sys.cycle;
      while (sb.next_cpl[7] != prod[7]) begin
        repeat (100) @(posedge sys.clk);
        if (sys.cycle - sb.last_progress > progress_limit) begin
          report_stall();
          $fatal(1, "ring 7: no progress for %0d cycles", progress_limit);
        end
      end
      cause_seen[15] = 0;
      drv.write(ring_reg(7, RingCtrl), 32'h5);
      drv.poll(ring_reg(7, RingStatus), 32'h3, 32'h3, 20000, data);
      drv.read(ring_reg(7, RingCons), cons);
      drv.read(ring_reg(7, RingCplIdx), data);
      ion_log::check(cons[15:0] == 16'(prod[7]) && data[15:0] == 16'(prod[7]), $sformatf(
                     "ring 7 drained at the end with consumer %0d and completion index %0d, %0d posted",
                     cons[15:0], data[15:0], prod[7]));
      wait_cause(15, "last drain of ring 7");
      wait_done();
      sb.final_checks(1);

      // Take the middle 80% of the row beats of rings 0 to 6, as top-util does
      if (mon_other.size() < 100) $fatal(1, "only %0d row beats of rings 0 to 6", mon_other.size());
      lo = mon_other.size() / 10;
      hi = mon_other.size() * 9 / 10;
      c_lo = mon_other[lo];
      c_hi = mon_other[hi];
      ring7_beats = count_in(mon_ring7, c_lo, c_hi);
      ring7_idle = count_in(mon_ring7_idle, c_lo, c_hi);
      util_other = real'(hi - lo) / real'(c_hi - c_lo);
      util_free = real'(hi - lo) / real'(c_hi - c_lo - ring7_beats);
      ring7_share = real'(ring7_beats) / real'(c_hi - c_lo);
      window = $sformatf("beats %0d to %0d of %0d of rings 0 to 6, cycles %0d to %0d", lo, hi,
                         mon_other.size(), c_lo, c_hi);
      ring7_done = 0;
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == 7 && sb.jobs[k].done) ring7_done++;
      ring7_note = $sformatf("%0d jobs posted and %0d completed, %0d row beats in the window, no posted job to complete in %0d of the window's %0d cycles",
                             ring7_posted, ring7_done, ring7_beats, ring7_idle, c_hi - c_lo);
      $display("[%0d] rings 0 to 6: %0d row beats in %0d read-channel cycles = %.2f%%, %.2f%% of the cycles without ring 7 row data (window: %s); ring 7: %s",
               sys.cycle, hi - lo, c_hi - c_lo, util_other * 100.0, util_free * 100.0, window,
               ring7_note);
      ion_log::check(ring7_done == ring7_posted && ring7_posted > 0, $sformatf(
                     "%0d ring 7 jobs posted, %0d completed", ring7_posted, ring7_done));

      // Left alone, ring 7 can empty only when its jobs all complete before the host refills
      // it, which a job's several memory latencies rule out, so allow 1% of the window
      if (!change_ring7) begin
        ion_log::check(ring7_idle * 100 <= c_hi - c_lo, $sformatf(
                       "ring 7 held no posted job in %0d of the window's %0d cycles", ring7_idle,
                       c_hi - c_lo));
      end

      // Ring 7 operations that started in the window, and what they found on the ring
      if (change_ring7) begin
        int unsigned total;
        int unsigned found;
        int unsigned waiting;
        int unsigned fetched_open;
        int unsigned held;
        int unsigned kind_total[string];
        int unsigned kind_found[string];
        string kinds;
        total = 0;
        found = 0;
        waiting = 0;
        fetched_open = 0;
        held = 0;
        foreach (ring7_ops[i]) begin
          ring7_op_t op;
          op = ring7_ops[i];
          $display("ring 7 %s from cycle %0d to %0d: %0d posted jobs to complete, %0d of them not fetched%s",
                   op.name, op.start, op.finish, op.pending, op.unfetched,
                   op.name == "pause" ? $sformatf(", %0d descriptors held back", op.held) :
                   op.name == "drain" ? $sformatf(", %0d descriptors left waiting", op.held) : "");
          if (op.start < c_lo || op.start >= c_hi) continue;
          total++;
          if (!kind_total.exists(op.name)) begin
            kind_total[op.name] = 0;
            kind_found[op.name] = 0;
          end
          kind_total[op.name]++;
          if (op.pending != 0) begin
            found++;
            kind_found[op.name]++;
          end
          if (op.unfetched != 0) waiting++;
          if (op.pending > op.unfetched) fetched_open++;
          if (op.held != 0) held++;
        end
        kinds = "";
        foreach (kind_total[k]) kinds = {kinds, $sformatf("%s %0d of %0d, ", k, kind_found[k],
                                                          kind_total[k])};
        ring7_ops_note = $sformatf("%0d of %0d ring 7 operations that started in the window found posted jobs to complete (%s%0d with descriptors not fetched, %0d with fetched jobs open, %0d pauses or drains that held descriptors back)",
                                   found, total, kinds, waiting, fetched_open, held);
        $display("[%0d] %s", sys.cycle, ring7_ops_note);

        // The host refills ring 7 within its polling time, and a job of ring 7 takes several
        // memory latencies to complete, so every pause and drain must find work. A rebase can
        // find the ring empty when the host had no free slot to post into until the drain
        // before it ended, so rebases count only toward the total. Six is two full rounds.
        foreach (kind_total[k]) begin
          if (k == "pause" || k == "drain") begin
            ion_log::check(kind_found[k] == kind_total[k], $sformatf(
                           "only %0d of %0d ring 7 %ss in the window found posted jobs", kind_found[k],
                           kind_total[k], k));
          end
        end
        ion_log::check(found >= 6, $sformatf(
                       "only %0d ring 7 operations in the window found posted jobs, fewer than 6",
                       found));
      end
    endtask

    // Row data share of rings 0 to 6 beside ring 7 left alone, then changed over and over
    task test_traffic_util();
      real plain_other;
      real plain_free;
      real plain_ring7;
      real changed_other;
      real changed_free;
      real changed_ring7;
      string plain_window;
      string changed_window;
      string plain_note;
      string changed_note;
      fork
        read_monitor();
      join_none
      traffic_util_pass(0, plain_other, plain_free, plain_ring7, plain_window, plain_note);
      reset_dut(10, 0);
      traffic_util_pass(1, changed_other, changed_free, changed_ring7, changed_window, changed_note);
      $display("traffic-util: rings 0 to 6 row data share %.2f%% with ring 7 left alone (%s), %.2f%% with ring 7 paused, drained, rebased and resized over and over (%s), a difference of %.2f points",
               plain_other * 100.0, plain_window, changed_other * 100.0, changed_window,
               (plain_other - changed_other) * 100.0);
      $display("traffic-util: ring 7 row data share %.2f%% and %.2f%%; rings 0 to 6 over the cycles without ring 7 row data %.2f%% and %.2f%%",
               plain_ring7 * 100.0, changed_ring7 * 100.0, plain_free * 100.0, changed_free * 100.0);
      $display("traffic-util: ring 7 left alone: %s", plain_note);
      $display("traffic-util: ring 7 changed: %s", changed_note);
      $display("traffic-util: ring 7 changes: pause %0d, drain %0d, rebase %0d, resize %0d; %s",
               op_count.exists("pause") ? op_count["pause"] : 0,
               op_count.exists("drain") ? op_count["drain"] : 0,
               op_count.exists("rebase") ? op_count["rebase"] : 0,
               op_count.exists("resize") ? op_count["resize"] : 0, ring7_ops_note);
      ion_log::check(plain_other - changed_other <= 0.02 && changed_other - plain_other <= 0.02,
                     $sformatf("ring 7 changes moved the other rings' row data share by %.2f points, more than 2",
                               (plain_other - changed_other) * 100.0));
    endtask

    // Index read errors inside bags of more than 4,096 rows, with a clean long bag beside them
    task test_long_bag_meta_err();
      ion_version v;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      addr_t a;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      v = make_version(44, 64, 3000, 128);
      stage(v);
      mask = 0;
      mask[44] = 1;
      commit(mask);
      start_service();

      // Post one bag of 4,100 rows with an index error at entry 2,000
      js = fixed_job_stim(v.rows, 0, 0, 1, MaxBag + 4);
      d = place_job(js, 44, 64);
      a = d.index_addr + 4 * 2000;
      errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32, RespSlvErr);
      post(0, d);

      // Post the same shape with no error
      js = fixed_job_stim(v.rows, 0, 0, 1, MaxBag + 4);
      d = place_job(js, 44, 64);
      post(0, d);

      // Post short bags around a long bag whose index beat fails
      js = fixed_job_stim(v.rows, 1, 0, 3, 10);
      js.bag_rows[1] = MaxBag + 4;
      js.num_indices = 20 + MaxBag + 4;
      js.offsets[2] = js.offsets[1] + MaxBag + 4;
      js.offsets[3] = js.offsets[2] + 10;
      js.indices = new[js.num_indices];
      js.weights = new[js.num_indices];
      foreach (js.indices[i]) begin
        js.indices[i] = rng.range(0, v.rows - 1);
        js.weights[i] = 16'h3F80;
      end
      d = place_job(js, 44, 64);
      a = d.index_addr + 4 * 1000;
      errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32, RespDecErr);
      post(0, d);
      wait_done();
      sb.final_checks(1);
      for (int j = 0; j < 3; j++) begin
        $display("ring 0 index %0d: status 0x%03h first_bad_bag 0x%08h, %0d output beats",
                 j, sb.by_ring[0][j].record[0], sb.by_ring[0][j].record[1],
                 sb.by_ring[0][j].out_beats.size());
      end
    endtask

    // Short bags right after bags of more than 4,096 rows, with no error
    task test_long_bag_follow();
      ion_version v;
      logic [63:0] mask;
      int unsigned shapes[4][$];
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      v = make_version(45, 64, 3000, 128);
      stage(v);
      mask = 0;
      mask[45] = 1;
      commit(mask);
      start_service();
      shapes[0] = '{4125, 10, 4113, 4130, 23, 4101};
      shapes[1] = '{MaxBag + 4, 10};
      shapes[2] = '{10, MaxBag + 1, 7, 3};
      shapes[3] = '{MaxBag + 40, 30, MaxBag + 1, 1};
      foreach (shapes[n]) begin
        ion_job_stim js;
        ion_job_desc d;
        int unsigned total;
        string rows;
        js = fixed_job_stim(v.rows, n == 2 ? 1 : 0, n % 2, shapes[n].size(), 1);
        total = 0;
        rows = "";
        for (int b = 0; b < shapes[n].size(); b++) begin
          js.bag_rows[b] = shapes[n][b];
          js.offsets[b+1] = js.offsets[b] + shapes[n][b];
          total += shapes[n][b];
          rows = {rows, $sformatf(" %0d", shapes[n][b])};
        end
        js.num_indices = total;
        js.indices = new[total];
        js.weights = new[total];
        foreach (js.indices[i]) begin
          js.indices[i] = rng.range(0, v.rows - 1);
          js.weights[i] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
        end
        d = place_job(js, 45, 64);
        $display("ring 0 index %0d: bags of%s rows, index array at 0x%012h", n, rows, d.index_addr);
        post(0, d);
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Metadata errors after, across and among the weights of bags of more than 4,096 rows
    task test_long_bag_meta_cases();
      ion_version v;
      logic [63:0] mask;
      int unsigned shapes[6][$];
      int unsigned modes[6];
      bit on_weight[6];
      int unsigned at_entry[6];
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      v = make_version(46, 64, 3000, 128);
      stage(v);
      mask = 0;
      mask[46] = 1;
      commit(mask);
      start_service();
      shapes[0] = '{MaxBag + 4, 10};
      modes[0] = 0; on_weight[0] = 0; at_entry[0] = MaxBag + 12;
      shapes[1] = '{MaxBag + 4, 10};
      modes[1] = 0; on_weight[1] = 0; at_entry[1] = MaxBag + 4;
      shapes[2] = '{MaxBag + 4, 10};
      modes[2] = 1; on_weight[2] = 1; at_entry[2] = 2000;
      shapes[3] = '{MaxBag + 4, 10};
      modes[3] = 0; on_weight[3] = 1; at_entry[3] = 2000;
      shapes[4] = '{MaxBag + 4, 10};
      modes[4] = 2; on_weight[4] = 1; at_entry[4] = 2000;
      shapes[5] = '{10, MaxBag + 4, 40};
      modes[5] = 1; on_weight[5] = 1; at_entry[5] = MaxBag + 49;
      foreach (shapes[n]) begin
        ion_job_stim js;
        ion_job_desc d;
        int unsigned total;
        addr_t a;
        js = fixed_job_stim(v.rows, modes[n], 0, shapes[n].size(), 1);
        total = 0;
        for (int b = 0; b < shapes[n].size(); b++) begin
          js.bag_rows[b] = shapes[n][b];
          js.offsets[b+1] = js.offsets[b] + shapes[n][b];
          total += shapes[n][b];
        end
        js.num_indices = total;
        js.indices = new[total];
        js.weights = new[total];
        foreach (js.indices[i]) begin
          js.indices[i] = rng.range(0, v.rows - 1);
          js.weights[i] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
        end
        d = place_job(js, 46, 64);
        a = on_weight[n] ? d.weight_addr + 2 * at_entry[n] : d.index_addr + 4 * at_entry[n];
        errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32, RespSlvErr);
        $display("ring 0 index %0d: mode %0d, %0d bags, %s error on the beat of entry %0d at 0x%012h",
                 n, modes[n], shapes[n].size(), on_weight[n] ? "weight" : "index", at_entry[n], a);
        post(0, d);
      end
      wait_done();
      sb.final_checks(1);
      for (int j = 0; j < 6; j++) begin
        $display("ring 0 index %0d: status 0x%03h first_bad_bag 0x%08h, %0d output beats",
                 j, sb.by_ring[0][j].record[0], sb.by_ring[0][j].record[1],
                 sb.by_ring[0][j].out_beats.size());
      end
    endtask

    // Beat that holds an entry of an array, and the first beat at or after the entry
    function addr_t beat_of(addr_t base, int unsigned entry_bytes, int unsigned entry);
      addr_t a;
      a = base + addr_t'(entry_bytes) * addr_t'(entry);
      return {a[47:5], 5'b0};
    endfunction

    function addr_t beat_from(addr_t base, int unsigned entry_bytes, int unsigned entry);
      addr_t a;
      a = base + addr_t'(entry_bytes) * addr_t'(entry);
      return (a[4:0] == 0) ? a : {a[47:5] + 43'd1, 5'b0};
    endfunction

    // Move a job's index and weight arrays so that an entry starts a beat of each
    function void align_entries(ion_job_stim js, ion_job_desc d, int unsigned entry);
      d.index_addr = alloc(4 * js.indices.size() + 64, 32) + 4 * ((8 - entry % 8) % 8);
      d.weight_addr = alloc(2 * js.indices.size() + 64, 32) + 2 * ((16 - entry % 16) % 16);
      foreach (js.indices[i]) begin
        mem.write32(d.index_addr + 4 * i, js.indices[i]);
        mem.write16(d.weight_addr + 2 * i, js.weights[i]);
      end
    endfunction

    // Failed index and weight beats that no bag uses, each job alone on the ring
    // Every case runs twice: once with the used entries ending on a beat boundary, so that a
    // failed beat past them is the next one at the head of its buffer, and once with the arrays
    // placed at random.
    task test_meta_err_unused();
      ion_version v;
      logic [63:0] mask;
      string names[7];
      int unsigned modes[7];
      int unsigned shapes[7][$];
      int unsigned counts[7];
      int unsigned used[7];
      logic [31:0] want_status[7];
      int unsigned want_written[7];
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 1);
      v = make_version(47, 64, 3000, 128);
      stage(v);
      mask = 0;
      mask[47] = 1;
      commit(mask);
      start_service();

      // Cases and their outcomes by the specification's rule
      names[0] = "decreasing offset at bag 2";
      modes[0] = 0; shapes[0] = '{10, 10, 10}; counts[0] = 30; used[0] = 20;
      want_status[0] = 32'h4; want_written[0] = 2;
      names[1] = "decreasing offset at bag 2, weighted";
      modes[1] = 1; shapes[1] = '{12, 9, 10}; counts[1] = 48; used[1] = 21;
      want_status[1] = 32'h4; want_written[1] = 2;
      names[2] = "bag 2 ends past the index count";
      modes[2] = 0; shapes[2] = '{10, 10, 30}; counts[2] = 40; used[2] = 20;
      want_status[2] = 32'h4; want_written[2] = 2;
      names[3] = "entries past the last bag, max";
      modes[3] = 2; shapes[3] = '{10, 10}; counts[3] = 40; used[3] = 20;
      want_status[3] = 32'h0; want_written[3] = 2;
      names[4] = "entries past the last bag, weighted";
      modes[4] = 1; shapes[4] = '{10, 6}; counts[4] = 64; used[4] = 16;
      want_status[4] = 32'h0; want_written[4] = 2;
      names[5] = "offsets read error";
      modes[5] = 0; shapes[5] = '{3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3}; counts[5] = 52;
      want_status[5] = 32'h10;
      names[6] = "failed beat holding the last entry used";
      modes[6] = 0; shapes[6] = '{10, 10}; counts[6] = 40; used[6] = 20;
      want_status[6] = 32'h10; want_written[6] = 1;

      for (int job = 0; job < 14; job++) begin
        int unsigned n;
        bit aligned;
        ion_job_stim js;
        ion_job_desc d;
        ion_job_rec rec;
        int unsigned total;
        int unsigned written;
        addr_t failed[$];
        longint unsigned start;
        string placing;
        n = job % 7;
        aligned = (job < 7);
        placing = aligned ? "used entries end on a beat" : "arrays placed at random";
        js = fixed_job_stim(v.rows, modes[n], job % 2, shapes[n].size(), 1);
        total = 0;
        for (int b = 0; b < shapes[n].size(); b++) begin
          js.bag_rows[b] = shapes[n][b];
          js.offsets[b+1] = js.offsets[b] + shapes[n][b];
          total += shapes[n][b];
        end

        // Let offsets decrease at bag 2 in the first two cases
        if (n <= 1) js.offsets[3] = js.offsets[2] - 1;
        js.num_indices = counts[n];
        js.indices = new[(total > counts[n]) ? total : counts[n]];
        js.weights = new[js.indices.size()];
        foreach (js.indices[i]) begin
          js.indices[i] = rng.range(0, v.rows - 1);
          js.weights[i] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
        end
        d = place_job(js, 47, 64);

        // Fail the offsets beat of the last offset; bags up to the first offset it holds run
        if (n == 5) begin
          addr_t beat;
          int unsigned first_offset;
          beat = beat_of(d.offsets_addr, 4, 12);
          first_offset = (beat > d.offsets_addr) ? (beat - d.offsets_addr) / 4 : 0;
          failed.push_back(beat);
          used[5] = 3 * (first_offset - 1);
          want_written[5] = first_offset - 1;
        end
        if (aligned) align_entries(js, d, used[n]);

        // Fail the first index beat past the used entries, or the one holding the last used entry
        if (n == 6) failed.push_back(beat_of(d.index_addr, 4, used[n] - 1));
        else failed.push_back(beat_from(d.index_addr, 4, used[n]));
        if (modes[n] == 1) failed.push_back(beat_from(d.weight_addr, 2, used[n]));
        foreach (failed[i]) begin
          errs.add(KindMeta, failed[i], failed[i] + 32, (i % 2 == 0) ? RespSlvErr : RespDecErr);
        end
        ion_log::check(beat_from(d.index_addr, 4, used[n]) <= d.index_addr + 4 * (counts[n] - 1),
                       $sformatf("%s: the failed index beat lies past the index count", names[n]));
        $display("[%0d] ring 0 index %0d: %s, mode %0d, %0d bags, %0d of %0d entries used, %0d failed beats, %s",
                 sys.cycle, job, names[n], modes[n], shapes[n].size(), used[n], counts[n],
                 failed.size(), placing);
        post(0, d);

        // Wait for the job, so that its metadata fetch runs alone
        start = sys.cycle;
        while (sb.next_cpl[0] <= job && sys.cycle - start < 100000) @(posedge sys.clk);
        ion_log::check(sb.next_cpl[0] > job, $sformatf("%s: the job did not complete", names[n]));
        if (sb.next_cpl[0] <= job) break;

        // The engine read every failed beat, and the record follows the rule
        foreach (failed[i]) begin
          ion_log::check(axi.err_beats_sent.exists(failed[i]), $sformatf(
                         "%s: failed beat 0x%012h was never read", names[n], failed[i]));
        end
        rec = sb.by_ring[0][job];
        written = 0;
        for (int b = 0; b < shapes[n].size(); b++) if (rec.out_beats.exists({b, 8'd0})) written++;
        ion_log::check(rec.cand[0].status == want_status[n], $sformatf(
                       "%s: the model expects status 0x%03h, the specification 0x%03h", names[n],
                       rec.cand[0].status, want_status[n]));
        ion_log::check(rec.record[0] == want_status[n] && rec.record[1] == 32'hFFFF_FFFF &&
                       written == want_written[n], $sformatf(
                       "%s: status 0x%03h first_bad_bag 0x%08h with %0d bags written, expected 0x%03h none %0d",
                       names[n], rec.record[0], rec.record[1], written, want_status[n],
                       want_written[n]));
        $display("[%0d] ring 0 index %0d: status 0x%03h first_bad_bag 0x%08h, %0d bags written",
                 sys.cycle, job, rec.record[0], rec.record[1], written);
      end
      wait_done();
      sb.final_checks(1);
    endtask
