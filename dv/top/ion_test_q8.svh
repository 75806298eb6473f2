// Q8 tables, format changes and the accumulator's rate

    // Accumulator probe counts
    longint unsigned take_cycles[$];
    bit take_watch;
    longint unsigned hazard_cycles;
    bit probe_monitor_on;

    // Count the cycles in which the accumulator takes a group or waits on a hazard
    task probe_monitor();
      forever begin
        @(posedge sys.clk);
        if (!sys.rst_n) continue;
        if (take_watch && sys.accum_take) take_cycles.push_back(sys.cycle);
        if (sys.accum_hazard) hazard_cycles++;
      end
    endtask

    function void start_probe_monitor();
      if (probe_monitor_on) return;
      probe_monitor_on = 1;
      fork
        probe_monitor();
      join_none
    endfunction

    // Fail a test that needs build Q when it runs on build S
    function bit need_build_q();
      ion_log::check(build_q, {"test ", test_name, " needs build Q"});
      return build_q;
    endfunction

    // Stage a list of versions and commit them at once
    task commit_list(ion_version vs[$]);
      logic [63:0] mask;
      mask = 0;
      foreach (vs[i]) begin
        stage(vs[i]);
        mask[vs[i].table_id] = 1;
      end
      commit(mask);
    endtask

    // Bags of a job whose every output beat has been written
    function int unsigned bags_done(ion_job_rec rec);
      return rec.out_beats.size() / (rec.cand[0].row_bytes / 32);
    endfunction

    task wait_bags(ion_job_rec rec, int unsigned bags, string what);
      longint unsigned start;
      start = sys.cycle;
      while (bags_done(rec) < bags) begin
        @(posedge sys.clk);
        if (sys.cycle - start > 200000) $fatal(1, "%s: bag %0d was never written", what, bags - 1);
      end
    endtask

    // Set every index and weight of a job stimulus from fixed bag sizes
    function void fill_bags(ion_job_stim js, int unsigned sizes[$], int unsigned table_rows);
      js.num_bags = sizes.size();
      js.bag_rows = new[sizes.size()];
      js.offsets = new[sizes.size() + 1];
      js.offsets[0] = 0;
      foreach (sizes[b]) begin
        js.bag_rows[b] = sizes[b];
        js.offsets[b+1] = js.offsets[b] + sizes[b];
      end
      js.num_indices = js.offsets[sizes.size()];
      js.indices = new[js.num_indices];
      js.weights = new[js.num_indices];
      foreach (js.indices[n]) begin
        js.indices[n] = rng.range(0, table_rows - 1);
        js.weights[n] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
      end
    endfunction

    // Staging writes of either format: refused as malformed or taken
    task try_stage(int table_id, addr_t base, int unsigned dim, int unsigned stride, bit valid,
                   int unsigned fmt, bit refused, string what);
      logic [31:0] data;
      drv.write(RegStageBaseLo, base[31:0]);
      drv.write(RegStageBaseHi, base[47:32]);
      drv.write(RegStageRows, 100);
      drv.write(RegStageStride, stride);
      drv.write(RegStageDim, {11'b0, 1'(fmt), 3'b0, valid, 7'b0, 9'(dim)});
      drv.write(RegStageTable, table_id);
      drv.write(RegStageWrite, 1);
      drv.read(RegError, data);
      ion_log::check(data == (refused ? 32'h2 : 32'h0), $sformatf(
                     "%s: ERROR reads 0x%08h after a staging write of D %0d stride %0d valid %0d format %0d, expected it %s",
                     what, data, dim, stride, valid, fmt, refused ? "refused" : "taken"));
      if (data != 0) drv.write(RegError, data);
      drv.write(RegTableSelect, table_id);
      drv.read(RegTableState, data);
      ion_log::check(data[17] == (valid && !refused) && data[16] == 0, $sformatf(
                     "%s: TABLE_STATE of table %0d reads 0x%08h after the staging write", what,
                     table_id, data));
      $display("[%0d] %s: D %0d stride %0d valid %0d format %0d %s", sys.cycle, what, dim, stride,
               valid, fmt, refused ? "refused" : "taken");
    endtask

    // Format bit, capability bit and the stride rule of each format
    task test_format_regs();
      ion_version v;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      addr_t base;
      expect_error_causes = 1;
      check_reset_values();
      base = 48'h0E00_0000_0000;
      if (!build_q) begin
        try_stage(3, base, 64, 96, 1, 1, 1, "Q8 in build S");
        try_stage(4, base, 64, 128, 1, 1, 1, "Q8 in build S");
        try_stage(5, base, 64, 128, 0, 1, 1, "Q8 not valid in build S");
        try_stage(6, base, 64, 128, 1, 0, 0, "bfloat16 in build S");
      end else begin
        try_stage(3, base, 64, 64, 1, 1, 1, "Q8 stride below D + 8");
        try_stage(4, base, 64, 96, 1, 1, 0, "Q8 stride at least D + 8");
        try_stage(5, base, 80, 64, 1, 1, 1, "Q8 stride below D + 8");
        try_stage(6, base, 80, 96, 1, 1, 0, "Q8 stride at least D + 8");
        try_stage(7, base, 256, 256, 1, 1, 1, "Q8 stride below D + 8");
        try_stage(8, base, 256, 288, 1, 1, 0, "Q8 stride at least D + 8");
        try_stage(9, base, 64, 96, 1, 0, 1, "bfloat16 stride below 2 D");
        try_stage(10, base, 72, 96, 1, 1, 1, "Q8 dimension not a multiple of 16");
        try_stage(11, base, 48, 96, 1, 1, 1, "Q8 dimension below 64");
        try_stage(12, base, 272, 320, 1, 1, 1, "Q8 dimension above 256");
        try_stage(13, base, 64, 112, 1, 1, 1, "Q8 stride not a multiple of 32");
        try_stage(14, base + 16, 64, 96, 1, 1, 1, "Q8 base not a multiple of 32");
        try_stage(15, base, 64, 96, 0, 1, 0, "Q8 not valid");
      end

      // Commit a table, run a job on it, then commit it in the other format where there is one
      irq_enable = 32'h0100_00FF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 2, 1);
      v = make_version(20, 80, 200, 160, 112, 136, 0, build_q ? 1 : 0);
      stage(v);
      mask = 0;
      mask[20] = 1;
      commit(mask);
      start_service();
      js = fixed_job_stim(v.rows, 1, 0, 2, 9);
      d = place_job(js, 20, 80);
      post(0, d);
      wait_done();
      if (build_q) begin
        start_service();
        v = make_version(20, 80, 200, 160, 112, 136, 0, 0);
        stage(v);
        commit(mask);
        js = fixed_job_stim(v.rows, 0, 1, 2, 9);
        d = place_job(js, 20, 80);
        post(0, d);
        wait_done();
      end
      sb.final_checks(1);
    endtask

    // Q8 tables of every dimension from 64 to 256, every mode and both output formats
    task test_q8_dims();
      ion_version tabs[$];
      ion_job_stim js;
      ion_job_desc d;
      int unsigned sizes[$] = '{0, 1, 5, 8, 9, 17, 40};
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 2);
      setup_ring(5, 4, 1);

      // Strides of the smallest size and one or two beats more; odd tables start near a page end
      for (int i = 0; i < 13; i++) begin
        int unsigned dim;
        dim = 64 + 16 * i;
        tabs.push_back(make_version(50 + i, dim, 600, (min_stride_beats(dim, 1) + i % 3) * 32, 112,
                                    136, (i % 2 == 1) ? 4096 - 32 * (1 + i % 4) : 0, 1));
      end
      commit_list(tabs);
      start_service();
      foreach (tabs[i]) begin
        for (int mode = 0; mode < 3; mode++) begin
          js = new_job_stim(tabs[i].rows);
          js.mode = mode;
          js.fmt = (mode + i) % 2;
          fill_bags(js, sizes, tabs[i].rows);
          d = place_job(js, tabs[i].table_id, tabs[i].dim);
          post((mode == 1) ? 5 : 0, d);
        end
        $display("[%0d] posted the jobs of D %0d", sys.cycle, tabs[i].dim);
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Bfloat16 and Q8 jobs back to back on one ring and across rings
    task test_q8_mixed();
      ion_version tabs[$];
      ion_version bf[$];
      ion_version q8[$];
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_rings(8);
      bf.push_back(make_version(2, 64, 3000, 128, 112, 136, 0, 0));
      q8.push_back(make_version(3, 64, 3000, 96, 112, 136, 0, 1));
      bf.push_back(make_version(4, 192, 2000, 384, 112, 136, 0, 0));
      q8.push_back(make_version(5, 80, 2000, 96, 112, 136, 4096 - 64, 1));
      q8.push_back(make_version(6, 256, 1500, 288, 112, 136, 0, 1));
      bf.push_back(make_version(7, 128, 2000, 256, 112, 136, 4096 - 32, 0));
      foreach (bf[i]) tabs.push_back(bf[i]);
      foreach (q8[i]) tabs.push_back(q8[i]);
      commit_list(tabs);
      start_service();

      // Alternate the formats on ring 0 and ring the doorbell once per eight jobs
      for (int n = 0; n < 24; n++) begin
        ion_version v;
        ion_job_stim js;
        ion_job_desc d;
        v = (n % 2 == 0) ? bf[(n / 2) % bf.size()] : q8[(n / 2) % q8.size()];
        js = new_job_stim(v.rows);
        js.srandom(rng.next());
        js.max_bags = 3;
        js.max_bag = 12;
        js.big_bag_pct = 0;
        if (!js.randomize()) ion_log::fail("job randomize failed");
        d = place_job(js, v.table_id, v.dim);
        post(0, d, n % 8 == 7);
      end
      $display("[%0d] posted 24 jobs of alternating formats on ring 0", sys.cycle);

      // Mix the formats over every ring
      random_jobs(32 * job_count_scale, tabs, 0);
      wait_done();
      sb.final_checks(1);
    endtask

    // A table turns from bfloat16 to Q8 and back, between two bags of a job and between jobs
    task test_q8_format_commit();
      ion_version v;
      ion_version old_versions[$];
      ion_job_stim js;
      ion_job_desc d;
      ion_job_rec rec;
      logic [63:0] mask;
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      setup_ring(1, 3, 1);
      mask = 0;
      mask[7] = 1;
      v = make_version(7, 128, 2000, 256, 112, 136, 0, 0);
      stage(v);
      commit(mask);
      old_versions.push_back(v);
      start_service();

      // A bfloat16 job of four bags; the table turns Q8, with another D, once bag 0 is written
      js = fixed_job_stim(v.rows, 0, 0, 4, 300);
      d = place_job(js, 7, 128);
      post(0, d);
      rec = sb.by_ring[0][prod[0] - 1];
      wait_bags(rec, 1, "bfloat16 job");
      v = make_version(7, 144, 2000, 256, 112, 136, 0, 1);
      stage(v);
      commit(mask, 0);
      old_versions.push_back(v);
      $display("[%0d] table 7 turned Q8 (gen %0d) with %0d of 4 bags of the bfloat16 job written",
               sys.cycle, v.gen, bags_done(rec));
      ion_log::check(bags_done(rec) < 4, "the commit to Q8 did not land between two bags");

      // A Q8 job of four bags; the table turns back to bfloat16 once bag 0 is written
      js = fixed_job_stim(v.rows, 1, 1, 4, 300);
      d = place_job(js, 7, 144);
      post(0, d);
      rec = sb.by_ring[0][prod[0] - 1];
      wait_bags(rec, 1, "Q8 job");
      v = make_version(7, 128, 2000, 256, 112, 136, 0, 0);
      stage(v);
      commit(mask, 0);
      old_versions.push_back(v);
      $display("[%0d] table 7 turned bfloat16 (gen %0d) with %0d of 4 bags of the Q8 job written",
               sys.cycle, v.gen, bags_done(rec));
      ion_log::check(bags_done(rec) < 4, "the commit to bfloat16 did not land between two bags");
      js = fixed_job_stim(v.rows, 2, 0, 2, 50);
      d = place_job(js, 7, 128);
      post(1, d);
      wait_done();

      // Flip the format after each short job on two rings, so that some jobs are admitted on
      // either side of a commit; the dimension stays, so either version fits the output rows
      start_service();
      for (int n = 0; n < 12; n++) begin
        js = new_job_stim(2000);
        js.srandom(rng.next());
        js.max_bags = 2;
        js.max_bag = 30;
        js.big_bag_pct = 0;
        if (!js.randomize()) ion_log::fail("job randomize failed");
        d = place_job(js, 7, 128);
        post(n % 2, d);
        repeat (rng.range(0, 400)) @(posedge sys.clk);
        v = make_version(7, 128, 2000, 256, 112, 136, 0, (n % 2 == 0) ? 1 : 0);
        stage(v);
        commit(mask);
        old_versions.push_back(v);
      end
      wait_done();
      sb.final_checks(1);
      for (int i = 0; i < old_versions.size() - 1; i++) begin
        ion_log::check(sb.event_seen.exists(7) && sb.event_seen[7].exists(old_versions[i].gen),
                       $sformatf("no retire event of table 7 gen %0d", old_versions[i].gen));
      end
    endtask

    // First beat of each row of a version that crosses a 4 KB page, and its first part's beats
    function void split_rows(ion_version v, ref int unsigned rows[$], ref int unsigned first[$]);
      rows.delete();
      first.delete();
      for (int unsigned r = 0; r < v.rows; r++) begin
        addr_t a;
        int unsigned offset;
        a = v.base + addr_t'(r) * addr_t'(v.stride);
        offset = a[11:0];
        if (offset + 32 * v.read_beats() > 4096) begin
          rows.push_back(r);
          first.push_back((4096 - offset) / 32);
        end
      end
    endfunction

    // Q8 rows split at 4 KB, returned out of order, with SLVERR or DECERR on either part
    task test_q8_split();
      ion_version tabs[$];
      int unsigned err_rows[$];
      int unsigned ok_rows[$];
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 2);
      setup_ring(3, 4, 1);
      tabs.push_back(make_version(21, 256, 1500, 288, 112, 136, 0, 1));
      tabs.push_back(make_version(22, 80, 2000, 96, 112, 136, 4096 - 32, 1));
      tabs.push_back(make_version(23, 144, 1500, 160, 112, 136, 4096 - 64, 1));
      commit_list(tabs);
      axi.lat_min = 20;
      axi.lat_max = 600;
      axi.interleave_pct = 40;
      axi.keep_row_reads = 1;

      // Give errors to one part of some split rows, alternating the part and the code
      foreach (tabs[t]) begin
        int unsigned rows[$];
        int unsigned first[$];
        int unsigned step;
        split_rows(tabs[t], rows, first);
        ion_log::check(rows.size() >= 16, $sformatf("table %0d has only %0d split rows",
                                                   tabs[t].table_id, rows.size()));
        step = rows.size() / 16;
        for (int j = 0; j < 16; j++) begin
          int unsigned r;
          addr_t a;
          r = rows[j*step];
          a = tabs[t].base + addr_t'(r) * addr_t'(tabs[t].stride);
          if (j % 2 == 1) begin
            ok_rows.push_back(t * 100000 + r);
            continue;
          end
          if (j % 4 == 2) a += 32 * (tabs[t].read_beats() - 1);
          else a += 32 * (first[j*step] - 1);
          errs.add(KindRow, a, a + 32, (j % 8 < 4) ? RespSlvErr : RespDecErr);
          err_rows.push_back(t * 100000 + r);
        end
        $display("[%0d] table %0d: %0d of %0d rows split at a page, 8 of them given an error",
                 sys.cycle, tabs[t].table_id, rows.size(), tabs[t].rows);
      end
      start_service();

      // Bags of split rows with and without errors, in every mode and format
      foreach (tabs[t]) begin
        for (int mode = 0; mode < 3; mode++) begin
          for (int fmt = 0; fmt < 2; fmt++) begin
            int bags[$];
            ion_job_stim js;
            ion_job_desc d;
            int oks[$];
            bags.delete();
            foreach (ok_rows[i]) if (ok_rows[i] / 100000 == t) oks.push_back(ok_rows[i] % 100000);

            // All the split rows, then two of them in partial 0 of a 9-row bag
            foreach (oks[i]) bags.push_back(oks[i]);
            bags.push_back(-1);
            bags.push_back(oks[mode]);
            repeat (7) bags.push_back(rng.range(0, tabs[t].rows - 1));
            bags.push_back(oks[mode + 1]);
            bags.push_back(-1);
            foreach (err_rows[i]) begin
              if (err_rows[i] / 100000 == t && (i + mode + fmt) % 3 == 0) begin
                bags.push_back(rng.range(0, tabs[t].rows - 1));
                bags.push_back(err_rows[i] % 100000);
                bags.push_back(-1);
              end
            end
            bags.push_back(rng.range(0, tabs[t].rows - 1));
            js = listed_job_stim(tabs[t].rows, mode, fmt, bags, 16'h3F90);
            d = place_job(js, tabs[t].table_id, tabs[t].dim);
            post((t + mode) % 2 == 0 ? 0 : 3, d);
          end
        end
      end

      // Random jobs over the same tables
      random_jobs(12 * job_count_scale, tabs, 0);
      wait_done();
      sb.final_checks(1);
      ion_log::check(sb.order.rows_split_page > 0, "no row was read in two parts at a page");
      split_return_order();
    endtask

    // Count the split rows whose second part returned data before the first part had ended
    function void split_return_order();
      int unsigned split;
      int unsigned second_first;
      int unsigned overlapped;
      split = 0;
      second_first = 0;
      overlapped = 0;
      for (int i = 0; i + 1 < axi.kept_reads.size(); i++) begin
        ion_read first;
        ion_read second;
        ion_region r;
        first = axi.kept_reads[i];
        second = axi.kept_reads[i+1];
        r = axi.find_region(first.addr);
        if (r == null || !axi.split_first_part(first, r)) continue;
        if (second.addr != first.addr + 32 * (first.len + 1)) continue;
        split++;
        if (second.last_cycle < first.first_cycle) second_first++;
        else if (second.first_cycle < first.last_cycle) overlapped++;
      end
      $display("[%0d] %0d split Q8 rows: second part wholly first in %0d, the parts interleaved in %0d",
               sys.cycle, split, second_first, overlapped);
      ion_log::check(split > 0 && second_first > 0, $sformatf(
                     "%0d split Q8 rows, %0d with the second part returned first", split,
                     second_first));
    endfunction

    // Bad indices, empty bags, long bags and read errors on Q8 tables
    task test_q8_errors();
      ion_version v0;
      ion_version v1;
      ion_version tabs[$];
      ion_job_stim js;
      ion_job_desc d;
      int bags[$];
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 2);
      setup_ring(2, 4, 1);
      v0 = make_version(24, 96, 3000, 128, 112, 136, 0, 1);
      v1 = make_version(25, 208, 3000, 224, 112, 136, 4096 - 32, 1);
      tabs.push_back(v0);
      tabs.push_back(v1);
      commit_list(tabs);

      // Row errors on a code beat and on the scale beat; rows 2000 and up are read only here
      errs.add(KindRow, v0.base + 2000 * 128, v0.base + 2000 * 128 + 32, RespSlvErr);
      errs.add(KindRow, v0.base + 2001 * 128 + 3 * 32, v0.base + 2001 * 128 + 4 * 32, RespDecErr);
      errs.add(KindRow, v1.base + 2000 * 224 + 6 * 32, v1.base + 2000 * 224 + 7 * 32, RespSlvErr);
      errs.add(KindRow, v1.base + 2001 * 224 + 2 * 32, v1.base + 2001 * 224 + 3 * 32, RespDecErr);
      start_service();

      foreach (tabs[t]) begin
        for (int mode = 0; mode < 3; mode++) begin
          for (int fmt = 0; fmt < 2; fmt++) begin
            // Empty bags around a 9-row bag, and indices at and past the row count
            bags = '{-1, 1, 2, 3, 4, 5, 6, 7, 8, 9, -1, -1, 10, 3000, 11, -1, 3001, 12, 13, -1};
            bags.push_back(14);
            bags.push_back(15);
            bags.push_back(32'h7FFF_FFFF);
            bags.push_back(-1);
            bags.push_back(5000);
            bags.push_back(-1);

            // Row read errors, and a row after the failing one
            bags.push_back(16);
            bags.push_back(2000 + (mode + fmt) % 2);
            bags.push_back(17);
            bags.push_back(-1);
            bags.push_back(18);
            js = listed_job_stim(tabs[t].rows, mode, fmt, bags, 16'hBF40);
            d = place_job(js, tabs[t].table_id, tabs[t].dim);
            post(t == 0 ? 0 : 2, d);
          end
        end

        // A bag of more than 4,096 rows between short bags, in sum and weighted mode
        for (int mode = 0; mode < 2; mode++) begin
          int unsigned sizes[$];
          sizes = '{3, MaxBag + 5, 0, 9};
          js = new_job_stim(1999);
          js.mode = mode;
          js.fmt = mode;
          fill_bags(js, sizes, 1999);
          d = place_job(js, tabs[t].table_id, tabs[t].dim);
          post(0, d);
        end
      end

      // A bag of exactly 4,096 rows, which is not too long
      begin
        int unsigned sizes[$];
        sizes = '{MaxBag, 1};
        js = new_job_stim(1999);
        js.mode = 1;
        js.fmt = 0;
        fill_bags(js, sizes, 1999);
        d = place_job(js, v0.table_id, v0.dim);
        post(2, d);
      end

      // An index read error inside a bag, and an output write error
      begin
        int unsigned sizes[$];
        addr_t a;
        sizes = '{20, 30, 5};
        js = new_job_stim(1999);
        js.mode = 0;
        js.fmt = 1;
        fill_bags(js, sizes, 1999);
        d = place_job(js, v1.table_id, v1.dim);
        a = d.index_addr + 4 * 35;
        errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32, RespSlvErr);
        post(0, d);
        js = new_job_stim(1999);
        js.mode = 2;
        js.fmt = 0;
        fill_bags(js, sizes, 1999);
        d = place_job(js, v0.table_id, v0.dim);
        errs.add(KindWrite, d.out_addr + d.out_stride, d.out_addr + d.out_stride + 32, RespDecErr);
        post(2, d);
      end
      $display("[%0d] posted %0d jobs with bad indices, empty and long bags and read errors",
               sys.cycle, prod[0] + prod[2]);
      wait_done();
      sb.final_checks(1);
    endtask

    // Abort a ring while it streams Q8 rows, twice between the two reads of a split row
    task test_q8_abort();
      ion_version v_split;
      ion_version v_other;
      ion_version tabs[$];
      logic [31:0] data;
      int unsigned aborted;
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 2);
      setup_ring(1, 4, 2);

      // Rows of table 27 never cross a page, so only ring 1 reads split rows
      v_split = make_version(26, 256, 3000, 288, 112, 136, 0, 1);
      v_other = make_version(27, 64, 3000, 128, 112, 136, 0, 1);
      tabs.push_back(v_split);
      tabs.push_back(v_other);
      commit_list(tabs);
      start_service();
      for (int round = 0; round < 4; round++) begin
        for (int n = 0; n < 3; n++) begin
          ion_job_stim js;
          ion_job_desc d;
          js = fixed_job_stim(v_split.rows, n % 3, n % 2, 2, 300);
          d = place_job(js, 26, 256);
          post(1, d, n == 2);
          js = fixed_job_stim(v_other.rows, (n + 1) % 3, 0, 2, 40);
          d = place_job(js, 27, 64);
          post(0, d, n == 2);
        end
        repeat (rng.range(800, 3000)) @(posedge sys.clk);
        foreach (sb.jobs[k]) if (sb.jobs[k].ring == 1 && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
        if (round < 3) begin
          longint unsigned start;

          // Hold the read address channel after the first part of a split row, abort, then
          // let the second part through
          axi.split_first = null;
          axi.after_split = null;
          axi.split_hold_armed = 1;
          start = sys.cycle;
          while (!axi.ar_hold && sys.cycle - start < 50000) @(posedge sys.clk);
          ion_log::check(axi.ar_hold, "no split Q8 row was read while ring 1 streamed");
          if (axi.ar_hold) begin
            $display("[%0d] aborting ring 1 between the two reads of the row at 0x%012h",
                     sys.cycle, axi.split_first.addr);
            drv.write(ring_reg(1, RingCtrl), 32'h9);
            repeat (30) @(posedge sys.clk);
            axi.ar_hold = 0;
            start = sys.cycle;
            while (axi.after_split == null && sys.cycle - start < 20000) @(posedge sys.clk);
            ion_log::check(axi.after_split != null &&
                           axi.after_split.addr == axi.split_first.addr + 32 * (axi.split_first.len + 1),
                           $sformatf("after the abort the next row read is 0x%012h, not the second part at 0x%012h",
                                     axi.after_split == null ? '0 : axi.after_split.addr,
                                     axi.split_first.addr + 32 * (axi.split_first.len + 1)));
          end else begin
            axi.split_hold_armed = 0;
            drv.write(ring_reg(1, RingCtrl), 32'h9);
          end
        end else begin
          $display("[%0d] aborting ring 1 with %0d row reads outstanding", sys.cycle,
                   axi.row_reads_out);
          drv.write(ring_reg(1, RingCtrl), 32'h9);
        end
        drv.poll(ring_reg(1, RingStatus), 32'h1, 32'h1, 200000, data);
        drv.write(ring_reg(1, RingCtrl), 32'h1);
        wait_done();
        start_service();
      end
      stop_service();
      sb.final_checks(1);
      aborted = 0;
      foreach (sb.jobs[k]) if (sb.jobs[k].done && sb.jobs[k].record[0][StAborted]) aborted++;
      $display("[%0d] %0d jobs completed as aborted, %0d of them cut short", sys.cycle, aborted,
               sb.order.jobs_cut);
      ion_log::check(sb.order.jobs_cut > 0, "no streaming Q8 job was cut short by an abort");
    endtask

    // A bag of 9 rows at D = 64 whose rows 1 to 7 are out of range, so rows 0 and 8 meet in
    // partial 0 a few cycles apart, beside bags of 1, 7, 8, 9 and 17 rows
    task test_bq3();
      ion_version tabs[$];
      if (!probes) ion_log::fail("the accumulator probes are not built in");
      start_probe_monitor();
      hazard_cycles = 0;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 1);
      tabs.push_back(make_version(10, 64, 100, 128, 112, 136, 0, 0));
      if (build_q) tabs.push_back(make_version(11, 64, 100, 96, 112, 136, 0, 1));
      commit_list(tabs);
      start_service();
      foreach (tabs[t]) begin
        for (int mode = 0; mode < 3; mode++) begin
          for (int fmt = 0; fmt < 2; fmt++) begin
            int bags[$];
            ion_job_stim js;
            ion_job_desc d;
            int unsigned sizes[5] = '{1, 7, 8, 9, 17};
            bags = '{0, 100, 101, 102, 103, 104, 105, 106, 1, -1};
            bags[0] = rng.range(0, 99);
            bags[8] = rng.range(0, 99);
            foreach (sizes[k]) begin
              repeat (sizes[k]) bags.push_back(rng.range(0, 99));
              bags.push_back(-1);
            end
            bags.push_back(rng.range(0, 99));
            repeat (7) bags.push_back(100 + rng.range(0, 50));
            bags.push_back(rng.range(0, 99));
            js = listed_job_stim(tabs[t].rows, mode, fmt, bags, 16'h3FA0);
            d = place_job(js, tabs[t].table_id, 64);
            post(0, d, fmt == 1);
          end
        end
        $display("[%0d] posted the bags of table %0d (format %0d)", sys.cycle, tabs[t].table_id,
                 tabs[t].fmt);
      end
      wait_done();
      sb.final_checks(1);
      $display("[%0d] the accumulator waited on a hazard in %0d cycles", sys.cycle, hazard_cycles);
      ion_log::check(hazard_cycles > 0, "the accumulator's hazard wait was never reached");
    endtask

    // Directed Q8 rows: the weighted pair, rounding near the bottom of the range, signed zeros
    // and non-finite values
    task test_q8_directed();
      ion_version v;
      logic [7:0] codes[];
      logic [31:0] scales[$];
      logic [31:0] biases[$];
      int unsigned patterns[$];
      int bag_list[$][$];
      logic [15:0] weight_list[$][$];
      if (!need_build_q()) return;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 1);
      setup_ring(1, 4, 1);
      v = make_version(12, 64, 64, 96, 112, 136, 0, 1);

      // Rows by scale, bias and code pattern: 0 all ones, 1 all 255, 2 the element number,
      // 3 all zeros, 4 codes 0 and 255 alternating, 5 the element number times 4.
      // Row 0 is the review's case: x = 2^-23, and with weight 0x3F81 w * x = 2^-23 + 2^-30.
      // Row 7 gives products below 2^-117, row 9 subnormal values, rows 10 to 13 non-finite
      // values and rows 14 to 16 zeros of either sign.
      scales = '{32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0001, 32'hBF80_0001, 32'h3F80_0001,
                 32'h3FFF_FFFF, 32'hBFFF_FFFF, 32'h0400_0001, 32'h0680_0003, 32'h0000_0003,
                 32'h7F80_0000, 32'h3F80_0000, 32'h7FC0_0000, 32'h7F00_0000, 32'hBF80_0000,
                 32'h0000_0000, 32'h8000_0000, 32'h3C00_0001, 32'hBC00_0001, 32'h4B80_0001};
      biases = '{32'hBF80_0000, 32'hC37F_0000, 32'h0000_0000, 32'h0000_0000, 32'hC37F_0000,
                 32'hC300_0000, 32'h4300_0000, 32'h0000_0000, 32'h8680_0000, 32'h8000_0000,
                 32'h0000_0000, 32'hFF80_0000, 32'h3F80_0000, 32'h0000_0000, 32'h8000_0000,
                 32'h8000_0000, 32'h8000_0000, 32'hBE00_0000, 32'h3E00_0000, 32'hCB80_0000};
      patterns = '{0, 1, 2, 2, 4, 5, 5, 2, 5, 2, 4, 2, 2, 1, 3, 2, 3, 5, 5, 2};
      codes = new[64];
      foreach (scales[r]) begin
        for (int e = 0; e < 64; e++) begin
          case (patterns[r])
            0: codes[e] = 8'd1;
            1: codes[e] = 8'd255;
            2: codes[e] = 8'(e);
            3: codes[e] = 8'd0;
            4: codes[e] = (e % 2 == 0) ? 8'd0 : 8'd255;
            default: codes[e] = 8'(e * 4);
          endcase
        end
        write_q8_row(v, r, codes, scales[r], biases[r]);
      end
      stage(v);
      commit(64'h1000);
      start_service();

      // Bags: the review's row alone; rows whose products are inexact, alone and cancelling in
      // one partial and across partials; products near 2^-117; non-finite rows; signed zeros
      bag_list = '{'{0}, '{1}, '{2}, '{2, 3}, '{2, 15, 15, 15, 15, 15, 15, 15, 3},
                   '{4, 5, 6, 5, 6, 5, 6, 5, 6, 5, 6, 5, 6, 5, 6, 5, 6}, '{7}, '{8}, '{7, 8, 9, 7, 8, 9},
                   '{10}, '{11}, '{12}, '{13}, '{11, 13}, '{14}, '{16},
                   '{14, 16, 14, 16, 14, 16, 14, 16, 14, 16}, '{15, 14, 16, 15, 14, 16, 15, 14, 16},
                   '{17, 18, 17, 18, 17, 18, 17, 18, 17}, '{19, 2, 19, 2, 19, 2, 19, 2, 19, 2}};
      weight_list = '{'{16'h3F81}, '{16'h3F81}, '{16'h3F81}, '{16'h3F81, 16'h3F83},
                      '{16'h3F81, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80,
                        16'h3F80, 16'h3F83},
                      '{16'h3F81, 16'h3F83, 16'hBF85, 16'h3F87, 16'hBF89, 16'h3F8B, 16'hBF8D,
                        16'h3F8F, 16'hBF91, 16'h3F93, 16'hBF95, 16'h3F97, 16'hBF99, 16'h3F9B,
                        16'hBF9D, 16'h3F9F, 16'hBFA1},
                      '{16'h3F81}, '{16'h3FFF}, '{16'h3F81, 16'h3FFF, 16'h3F81, 16'hBF81, 16'h3F81, 16'h3F81},
                      '{16'h3F81}, '{16'h3F81}, '{16'h3F81}, '{16'h4000}, '{16'h3F81, 16'h3F81},
                      '{16'h3F81}, '{16'h3F81},
                      '{16'h3F81, 16'hBF81, 16'h3F81, 16'hBF81, 16'h3F81, 16'hBF81, 16'h3F81,
                        16'hBF81, 16'h3F81, 16'hBF81},
                      '{16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80, 16'h3F80,
                        16'h3F80, 16'h3F80},
                      '{16'h3FAB, 16'h3FAB, 16'h3FAB, 16'h3FAB, 16'h3FAB, 16'h3FAB, 16'h3FAB,
                        16'h3FAB, 16'h3FAB},
                      '{16'h3F81, 16'h3F85, 16'h3F81, 16'h3F85, 16'h3F81, 16'h3F85, 16'h3F81,
                        16'h3F85, 16'h3F81, 16'h3F85}};
      for (int mode = 0; mode < 3; mode++) begin
        for (int fmt = 0; fmt < 2; fmt++) begin
          int rows[$];
          ion_job_stim js;
          ion_job_desc d;
          int unsigned n;
          foreach (bag_list[b]) begin
            int bag[$];
            bag = bag_list[b];
            foreach (bag[i]) rows.push_back(bag[i]);
            if (b != bag_list.size() - 1) rows.push_back(-1);
          end
          js = listed_job_stim(v.rows, mode, fmt, rows, 16'h3F80);
          n = 0;
          foreach (weight_list[b]) begin
            logic [15:0] weights[$];
            weights = weight_list[b];
            foreach (weights[i]) begin
              js.weights[n] = weights[i];
              n++;
            end
          end
          d = place_job(js, 12, 64);
          post(mode % 2, d);
          $display("[%0d] posted the directed bags in mode %0d, format %0d", sys.cycle, mode, fmt);
        end
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Q8 bags built to cancel, for the error bound: rows in pairs of opposite x, and two rows
    // of small noise in every 16
    task test_q8_cancel();
      ion_version v;
      logic [7:0] codes[];
      if (!need_build_q()) return;
      irq_enable = 32'h0100_00FF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      v = make_version(9, 64, 4096, 96, 112, 136, 0, 1);
      codes = new[64];
      for (int r = 0; r < 4096; r++) begin
        longint unsigned h;
        logic [31:0] scale;
        logic [31:0] bias;
        h = mix64(longint'(r / 2) * 77 + 5);
        if (r % 16 >= 14) h = mix64(h + r);
        foreach (codes[e]) begin
          longint unsigned g;
          g = mix64(h + e);
          codes[e] = g[7:0];
        end
        q8_ordinary(h, scale, bias);

        // Scale the noise rows down by 2^-12; a zero bias stays zero
        if (r % 16 >= 14) begin
          scale[30:23] = scale[30:23] - 12;
          if (bias[30:23] != 0) bias[30:23] = bias[30:23] - 12;
        end
        if (r % 2 == 1 && r % 16 < 14) begin
          scale[31] = !scale[31];
          bias[31] = !bias[31];
        end
        write_q8_row(v, r, codes, scale, bias);
      end
      stage(v);
      commit(64'h200);
      start_service();
      for (int mode = 0; mode < 2; mode++) begin
        for (int n = 0; n < 2; n++) begin
          ion_job_stim js;
          ion_job_desc d;
          js = fixed_job_stim(v.rows, mode, 0, 1, n == 0 ? 4096 : 300);
          foreach (js.indices[i]) begin
            longint unsigned h;
            h = mix64(i / 2 + n * 4096);
            js.indices[i] = (i + n * 18) % 4096;
            js.weights[i] = {1'b0, 8'(120 + h[3:0] % 10), h[10:4]};
          end
          d = place_job(js, 9, 64);
          foreach (js.indices[i]) mem.write32(d.index_addr + 4 * i, js.indices[i]);
          foreach (js.weights[i]) mem.write16(d.weight_addr + 2 * i, js.weights[i]);
          post(0, d);
          $display("[%0d] posted a cancelling bag of %0d rows in mode %0d", sys.cycle,
                   js.num_indices, mode);
        end
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Share of cycles in which the accumulator takes a group, for Q8 tables of one dimension
    task rate_pass(int unsigned dim, int unsigned jobs, output real rate, output real read_share);
      ion_version tabs[$];
      logic [63:0] mask;
      longint unsigned groups;
      int unsigned lo;
      int unsigned hi;
      rng = new(seed + dim);
      next_free = 48'h0D00_0000_0000;
      mem.clear();
      mem.gen_lo.delete();
      mem.gen_hi.delete();
      mem.gen_seed.delete();
      mem.gen_exp_lo.delete();
      mem.gen_exp_hi.delete();
      axi.reseed(seed * 100 + dim);
      axi.row_beat_cycles.delete();
      axi.lat_min = 150;
      axi.lat_max = 300;
      axi.ar_stall_pct = 0;
      axi.r_gap_pct = 0;
      axi.aw_stall_pct = 0;
      axi.w_stall_pct = 0;
      axi.interleave_pct = 0;
      irq_enable = 32'h0100_00FF;
      drv.write(RegIrqEnable, irq_enable);
      for (int r = 0; r < 8; r++) setup_ring(r, 6, 4);
      mask = 0;
      for (int t = 0; t < 2; t++) begin
        ion_version v;
        v = make_version(t, dim, 3000, min_stride_beats(dim, 1) * 32, 112, 136, 0, 1);
        stage(v);
        mask[t] = 1;
        tabs.push_back(v);
      end
      commit(mask);
      start_service();
      take_cycles.delete();
      take_watch = 1;
      groups = 0;

      // The load of the utilization target: bags of 20 to 200 rows, one-bag 20-row jobs
      for (int n = 0; n < jobs; n++) begin
        ion_job_stim js;
        ion_job_desc d;
        ion_version v;
        v = tabs[n % 2];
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
        foreach (js.bag_rows[b]) groups += js.bag_rows[b] * dim / 16;
        d = place_job(js, v.table_id, v.dim);
        post(n % 8, d, 0);
        if (n % 8 == 7) for (int r = 0; r < 8; r++) doorbell(r);
      end
      for (int r = 0; r < 8; r++) doorbell(r);
      while (!sb.all_done()) repeat (100) @(posedge sys.clk);
      wait_done();
      take_watch = 0;
      sb.final_checks(1);
      ion_log::check(take_cycles.size() == groups, $sformatf(
                     "D %0d: the accumulator took %0d groups, the jobs hold %0d", dim,
                     take_cycles.size(), groups));

      // Middle 80% of the groups, away from the start and the tail
      lo = take_cycles.size() / 10;
      hi = take_cycles.size() * 9 / 10;
      rate = real'(hi - lo) / real'(take_cycles[hi] - take_cycles[lo]);
      read_share = 0.0;
      foreach (axi.row_beat_cycles[i]) begin
        if (axi.row_beat_cycles[i] >= take_cycles[lo] && axi.row_beat_cycles[i] < take_cycles[hi]) begin
          read_share += 1.0;
        end
      end
      read_share = read_share / real'(take_cycles[hi] - take_cycles[lo]);
      $display("[%0d] D %0d: %0d groups in %0d cycles = %.2f%% (window: groups %0d to %0d of %0d), row data in %.2f%% of read-channel cycles",
               sys.cycle, dim, hi - lo, take_cycles[hi] - take_cycles[lo], rate * 100.0, lo, hi,
               take_cycles.size(), read_share * 100.0);
    endtask

    task test_q8_rate();
      int unsigned dims[4] = '{64, 80, 128, 256};
      real rates[4];
      real shares[4];
      int unsigned jobs;
      string line;
      if (!need_build_q()) return;
      if (!probes) begin
        ion_log::fail("the accumulator probes are not built in");
        return;
      end
      if (!$value$plusargs("rate_jobs=%d", jobs)) jobs = 24;
      start_probe_monitor();
      foreach (dims[i]) begin
        if (i != 0) reset_dut(10, 0);
        $display("[%0d] rate pass of %0d jobs on Q8 tables of D %0d", sys.cycle, jobs, dims[i]);
        rate_pass(dims[i], jobs, rates[i], shares[i]);
      end
      line = "";
      foreach (dims[i]) line = {line, $sformatf(" D %0d %.2f%%,", dims[i], rates[i] * 100.0)};
      $display("accumulator rate, Q8 tables, %0d jobs each, bags of 20 to 200 rows, latency 150 to 300 cycles:%s",
               jobs, line);

      // Fail on any share below the target
      foreach (dims[i]) begin
        $display("accumulator rate: D %0d at %.2f%%, target at least 85%%", dims[i],
                 rates[i] * 100.0);
        ion_log::check(rates[i] >= 0.85, $sformatf(
                       "accumulator rate: D %0d at %.2f%% is below 85%%", dims[i], rates[i] * 100.0));
      end
    endtask
