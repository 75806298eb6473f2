// Ionia-EMB top-level stimulus, environment and tests

package ion_env_pkg;

  import ion_pkg::*;
  import ion_ref_pkg::*;
  import ion_tb_pkg::*;

  // Table shape
  class ion_table_stim;
    rand int unsigned dim_beats;
    rand int unsigned extra_beats;
    rand int unsigned rows;
    int unsigned min_dim_beats = 4;
    int unsigned max_dim_beats = 16;
    int unsigned max_rows = 6000;

    constraint c_shape {
      dim_beats inside {[min_dim_beats : max_dim_beats]};
      extra_beats dist {0 := 6, [1 : 3] := 2};
      rows inside {[16 : max_rows]};
    }
  endclass

  // Job shape; bags, indices and weights are filled after randomize
  class ion_job_stim;
    rand int unsigned mode;
    rand int unsigned fmt;
    rand int unsigned num_bags;
    int unsigned max_bags = 12;
    int unsigned table_rows;
    ion_rng rng;

    // Error rates in percent
    int unsigned bad_index_pct = 0;
    int unsigned long_bag_pct = 0;
    int unsigned bad_offsets_pct = 0;
    int unsigned empty_bag_pct = 10;
    int unsigned big_bag_pct = 5;
    int unsigned min_bag = 0;
    int unsigned max_bag = 200;
    int unsigned fixed_bag = 0;

    int unsigned bag_rows[];
    logic [31:0] offsets[];
    logic [31:0] indices[];
    logic [15:0] weights[];
    int unsigned num_indices;

    constraint c_job {
      mode dist {0 := 4, 1 := 4, 2 := 2};
      fmt inside {[0 : 1]};
      num_bags inside {[1 : max_bags]};
    }

    function void post_randomize();
      int unsigned total;
      int unsigned base;
      bag_rows = new[num_bags];
      total = 0;
      foreach (bag_rows[b]) begin
        if (fixed_bag != 0) bag_rows[b] = fixed_bag;
        else if (rng.percent(long_bag_pct)) bag_rows[b] = rng.range(MaxBag + 1, MaxBag + 40);
        else if (rng.percent(empty_bag_pct)) bag_rows[b] = 0;
        else if (rng.percent(big_bag_pct)) bag_rows[b] = rng.range(max_bag, MaxBag);
        else bag_rows[b] = rng.range(min_bag, max_bag);
        total += bag_rows[b];
      end
      num_indices = total;
      indices = new[total];
      weights = new[total];
      foreach (indices[i]) begin
        indices[i] = rng.percent(bad_index_pct) ? table_rows + rng.range(0, 3) * rng.range(0, 9999)
                                                : rng.range(0, table_rows - 1);
        weights[i] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
      end

      // Offsets start anywhere and count from offsets[0]
      offsets = new[num_bags + 1];
      base = rng.range(0, 3) == 0 ? rng.next() % 32'h7FFF_0000 : 0;
      offsets[0] = base;
      foreach (bag_rows[b]) offsets[b+1] = offsets[b] + bag_rows[b];
      if (rng.percent(bad_offsets_pct)) begin
        int unsigned b;
        b = rng.range(0, num_bags - 1);
        if (rng.range(0, 1) == 1 && offsets[b] != 0) offsets[b+1] = offsets[b] - 1;
        else num_indices = (offsets[num_bags] - base) - rng.range(1, 3);
        if (int'(num_indices) < 0) num_indices = 0;
      end
    endfunction
  endclass

  // Ring shape
  class ion_ring_stim;
    rand int unsigned size_log2;
    rand int unsigned weight;

    constraint c_ring {
      size_log2 inside {[1 : 6]};
      weight inside {[0 : 15]};
    }
  endclass

  // Environment and tests
  class ion_env;
    virtual ion_sys_if sys;
    virtual ion_mem_if mem_vif;
    virtual ion_reg_if reg_vif;
    ion_mem mem;
    ion_err_map errs;
    ion_axi_mem axi;
    ion_lite_drv drv;
    ion_scoreboard sb;
    ion_rng rng;
    ion_rng service_rng;

    string test_name;
    int unsigned seed;
    string out_dir;
    addr_t next_free;
    logic [31:0] irq_enable;
    bit expect_error_causes;
    bit expect_halts;

    // Rings
    addr_t ring_desc[8];
    addr_t ring_cpl[8];
    int unsigned ring_size[8];
    int unsigned prod[8];
    bit ring_used[8];

    // Tables
    ion_version pending_version[64];
    bit commit_pending;

    // Thread state
    bit posting_done;
    bit branch_done;
    bit service_on;
    bit service_running;
    longint unsigned progress_limit = 400000;

    function new(virtual ion_sys_if sys, virtual ion_mem_if mem_vif, virtual ion_reg_if reg_vif);
      this.sys = sys;
      this.mem_vif = mem_vif;
      this.reg_vif = reg_vif;
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
      rng = new(seed);
      service_rng = new(seed + 1000);
      mem = new();
      errs = new();
      axi = new(mem_vif, sys, mem, errs, seed * 7 + 3);
      drv = new(reg_vif, sys, seed * 11 + 5);
      sb = new(sys, mem);
      sb.axi = axi;
      axi.sb = sb;
      next_free = 48'h0A00_0000_0000 + 48'(rng.range(0, 255)) * 48'h1_0000_0000;
    endfunction

    // Memory layout
    function addr_t alloc(longint unsigned bytes, int unsigned align = 4096);
      addr_t a;
      a = (next_free + align - 1) / align * align;
      next_free = a + bytes + 48'(rng.range(1, 4)) * 4096;
      return a;
    endfunction

    // Reset the engine and the memory together
    task reset_dut(int unsigned cycles, bit first_cycle_read);
      @(posedge sys.clk);
      #2;
      sys.rst_n = 0;
      reg_vif.req <= '0;
      repeat (cycles) @(posedge sys.clk);
      sb.reset_state();
      axi.regions.delete();
      drv.read_lock = new(1);
      drv.write_lock = new(1);
      foreach (ring_used[r]) begin
        ring_used[r] = 0;
        prod[r] = 0;
      end
      foreach (pending_version[t]) pending_version[t] = null;
      commit_pending = 0;
      if (!first_cycle_read) begin
        @(posedge sys.clk);
        sys.rst_n <= 1;
        @(posedge sys.clk);
      end else begin
        first_cycle_access();
      end
    endtask

    // Present a register read in the first cycle after reset rises
    task first_cycle_access();
      longint unsigned rise;
      logic [31:0] data;
      logic [1:0] resp;
      @(posedge sys.clk);
      sys.rst_n <= 1;
      reg_vif.req.ar.addr <= RegId;
      reg_vif.req.ar.prot <= '0;
      reg_vif.req.ar_valid <= 1;
      reg_vif.req.r_ready <= 1;
      rise = sys.cycle;
      forever begin
        @(posedge sys.clk);
        if (reg_vif.req.ar_valid && reg_vif.rsp.ar_ready) break;
        if (sys.cycle - rise > 1000) begin
          ion_log::fail("register read after reset was never accepted");
          break;
        end
      end
      $display("[%0d] first read after reset accepted %0d cycles after the rise", sys.cycle,
               sys.cycle - rise);
      reg_vif.req.ar_valid <= 0;
      forever begin
        @(posedge sys.clk);
        if (reg_vif.rsp.r_valid && reg_vif.req.r_ready) break;
        if (sys.cycle - rise > 2000) begin
          ion_log::fail("register read after reset was never answered");
          break;
        end
      end
      data = reg_vif.rsp.r.data;
      resp = reg_vif.rsp.r.resp;
      reg_vif.req.r_ready <= 0;
      ion_log::check(data == IdValue && resp == RespOkay, $sformatf(
                     "first read after reset gave 0x%08h resp %0d", data, resp));
    endtask

    // Check the reset values of the registers
    task check_reset_values();
      logic [31:0] data;
      drv.read(RegId, data);
      ion_log::check(data == 32'h494F_4E01, $sformatf("ID reads 0x%08h", data));
      drv.read(RegCaps, data);
      ion_log::check(data == 32'h0010_4008, $sformatf("CAPS reads 0x%08h", data));
      drv.read(RegStatus, data);
      ion_log::check(data == 32'h0000_0004, $sformatf("STATUS after reset reads 0x%08h", data));
      drv.read(RegIrqCause, data);
      ion_log::check(data == 0, $sformatf("IRQ_CAUSE after reset reads 0x%08h", data));
      drv.read(RegEventCount, data);
      ion_log::check(data == 0, $sformatf("EVENT_COUNT after reset reads 0x%08h", data));
      drv.read(RegCommitStatus, data);
      ion_log::check(data == 0, $sformatf("COMMIT_STATUS after reset reads 0x%08h", data));
      for (int t = 0; t < 64; t += 21) begin
        drv.write(RegTableSelect, t);
        drv.read(RegTableState, data);
        ion_log::check(data == 0, $sformatf("TABLE_STATE of table %0d after reset 0x%08h", t, data));
      end
      for (int r = 0; r < 8; r++) begin
        logic [15:0] base;
        base = RegRingBase + r * RegRingStride;
        drv.read(base + RingStatus, data);
        ion_log::check(data == 1, $sformatf("RING_STATUS of ring %0d after reset 0x%08h", r, data));
        drv.read(base + RingWeight, data);
        ion_log::check(data == 1, $sformatf("RING_WEIGHT of ring %0d after reset 0x%08h", r, data));
        drv.read(base + RingCplIdx, data);
        ion_log::check(data == 0, $sformatf("RING_CPL_IDX of ring %0d after reset 0x%08h", r, data));
        drv.read(base + RingProd, data);
        ion_log::check(data == 0, $sformatf("RING_PROD of ring %0d after reset 0x%08h", r, data));
      end
    endtask

    // Set up one ring and enable it
    task setup_ring(int r, int unsigned size_log2, int unsigned weight);
      logic [15:0] base;
      base = RegRingBase + r * RegRingStride;
      ring_size[r] = 1 << size_log2;
      ring_desc[r] = alloc(ring_size[r] * 64, 64);
      ring_cpl[r] = alloc(ring_size[r] * 32, 32);
      prod[r] = 0;
      ring_used[r] = 1;
      sb.set_ring(r, ring_desc[r], ring_size[r], ring_cpl[r]);
      drv.write(base + RingDescLo, ring_desc[r][31:0]);
      drv.write(base + RingDescHi, ring_desc[r][47:32]);
      drv.write(base + RingSize, size_log2);
      drv.write(base + RingCplLo, ring_cpl[r][31:0]);
      drv.write(base + RingCplHi, ring_cpl[r][47:32]);
      drv.write(base + RingWeight, weight);
      drv.write(base + RingCtrl, 1);
    endtask

    task setup_rings(int count);
      for (int r = 0; r < count; r++) begin
        ion_ring_stim rs;
        rs = new();
        rs.srandom(rng.next());
        if (!rs.randomize()) ion_log::fail("ring randomize failed");
        setup_ring(r, rs.size_log2, rs.weight);
      end
    endtask

    // Make a version with generated data in its own region
    function ion_version make_version(int table_id, int unsigned dim, int unsigned rows,
                                      int unsigned stride, int unsigned exp_lo = 112,
                                      int unsigned exp_hi = 136, int unsigned page_offset = 0);
      ion_version v;
      int gen;
      v = new();
      gen = sb.requested_gen[table_id];
      if (pending_version[table_id] != null) gen = pending_version[table_id].gen;
      v.table_id = table_id;
      v.gen = gen + 1;
      v.valid = 1;
      v.dim = dim;
      v.rows = rows;
      v.stride = stride;
      v.base = alloc(longint'(rows) * stride + 8192) + page_offset;
      mem.add_generated(v.base, v.base + longint'(rows) * stride, rng.next(), exp_lo, exp_hi);
      axi.add_region(table_id, v.gen, v.base, v.base + longint'(rows) * stride);
      return v;
    endfunction

    function ion_version random_version(int table_id);
      ion_table_stim ts;
      ts = new();
      ts.srandom(rng.next());
      if (!ts.randomize()) ion_log::fail("table randomize failed");
      return make_version(table_id, ts.dim_beats * 16, ts.rows, (ts.dim_beats + ts.extra_beats) * 32,
                          112, 136, rng.percent(30) ? 4096 - 32 * rng.range(1, 8) : 0);
    endfunction

    // Write a staged descriptor
    task stage(ion_version v);
      logic [31:0] data;
      drv.write(RegStageBaseLo, v.base[31:0]);
      drv.write(RegStageBaseHi, v.base[47:32]);
      drv.write(RegStageRows, v.rows);
      drv.write(RegStageStride, v.stride);
      drv.write(RegStageDim, {15'b0, v.valid, 7'b0, 9'(v.dim)});
      drv.write(RegStageTable, v.table_id);
      drv.write(RegStageWrite, 1);
      pending_version[v.table_id] = v;
    endtask

    // Commit the staged versions of a mask and wait until the commit applies
    task commit(logic [63:0] mask, bit add_candidates = 1);
      logic [31:0] data;
      for (int t = 0; t < 64; t++) begin
        if (mask[t] && pending_version[t] != null) begin
          ion_version v;
          v = pending_version[t];
          sb.add_version(v);
          sb.dump_version(v);
          if (add_candidates) begin
            foreach (sb.jobs[k]) begin
              if (!sb.jobs[k].done && sb.jobs[k].cand[0].desc.table_id == t) begin
                sb.add_candidate(sb.jobs[k], errs, v);
              end
            end
          end
        end
      end
      commit_pending = 1;
      drv.write(RegCommitMaskLo, mask[31:0]);
      drv.write(RegCommitMaskHi, mask[63:32]);
      drv.write(RegCommit, 1);
      drv.poll(RegCommitStatus, 1, 0, 200000, data);
      commit_pending = 0;
      for (int t = 0; t < 64; t++) begin
        if (mask[t] && pending_version[t] != null) begin
          drv.write(RegTableSelect, t);
          drv.read(RegTableState, data);
          ion_log::check(data[15:0] == 16'(pending_version[t].gen) && data[16] == pending_version[t].valid,
                         $sformatf("TABLE_STATE of table %0d reads 0x%08h after gen %0d committed",
                                   t, data, pending_version[t].gen));
          pending_version[t] = null;
        end
      end
    endtask

    // Candidate versions of a job posted now
    function void candidates(int table_id, ref ion_version cands[$]);
      ion_version v;
      cands.delete();
      v = sb.active_version(table_id);
      if (commit_pending && v != null && pending_version[table_id] == v) begin
        if (sb.versions[table_id].exists(v.gen - 1)) cands.push_back(sb.versions[table_id][v.gen - 1]);
        else cands.push_back(null);
      end
      if (v != null) cands.push_back(v);
    endfunction

    // Lay out one job's metadata and descriptor fields
    function ion_job_desc place_job(ion_job_stim js, int table_id, int unsigned dim);
      ion_job_desc d;
      int unsigned row_bytes;
      d = new();
      d.table_id = table_id;
      d.mode = js.mode;
      d.fmt = js.fmt;
      d.num_bags = js.num_bags;
      d.num_indices = js.num_indices;
      d.cookie = rng.next();
      row_bytes = (js.fmt == 0) ? 4 * dim : 2 * dim;
      d.out_stride = row_bytes + 32 * (rng.percent(20) ? rng.range(1, 3) : 0);
      d.offsets_addr = alloc(4 * (js.num_bags + 1) + 64, 32) + 4 * rng.range(0, 7);
      d.index_addr = alloc(4 * js.indices.size() + 64, 32) + 4 * rng.range(0, 7);
      d.weight_addr = alloc(2 * js.indices.size() + 64, 32) + 2 * rng.range(0, 15);
      d.out_addr = alloc(longint'(d.out_stride) * js.num_bags + 64, 32);
      foreach (js.offsets[i]) mem.write32(d.offsets_addr + 4 * i, js.offsets[i]);
      foreach (js.indices[i]) begin
        mem.write32(d.index_addr + 4 * i, js.indices[i]);
        mem.write16(d.weight_addr + 2 * i, js.weights[i]);
      end
      return d;
    endfunction

    function ion_job_stim new_job_stim(int unsigned table_rows);
      ion_job_stim js;
      js = new();
      js.rng = rng;
      js.table_rows = table_rows;
      return js;
    endfunction

    // Post one job on a ring once its completion slot is free
    task post(int r, ion_job_desc d, bit ring_now = 1, bit abort_ok = 0);
      ion_version cands[$];
      addr_t desc_addr;
      while (prod[r] - sb.last_cpl_idx[r] >= ring_size[r]) begin
        repeat (50) @(posedge sys.clk);
      end
      desc_addr = ring_desc[r] + (prod[r] % ring_size[r]) * 64;
      d.store(mem, desc_addr, rng.next());
      candidates(d.table_id, cands);
      void'(sb.add_job(r, prod[r], errs, cands, abort_ok));
      prod[r]++;
      if (ring_now) doorbell(r);
    endtask

    task doorbell(int r);
      drv.write(RegRingBase + r * RegRingStride + RingProd, prod[r] & 16'hFFFF);
    endtask

    // Host service: completions, events, halts and the interrupt line
    task service();
      logic [31:0] cause;
      logic [31:0] data;
      int unsigned round;
      service_running = 1;
      round = 0;
      while (service_on) begin
        int unsigned wait_cycles;
        wait_cycles = service_rng.range(50, 300);
        for (int i = 0; i < wait_cycles && !reg_vif.irq; i++) @(posedge sys.clk);
        round++;

        // Check the interrupt against the causes
        drv.read(RegIrqCause, cause);
        if ((cause & irq_enable) != 0) begin
          ion_log::check(drv.irq_after_r, $sformatf("irq_o low with IRQ_CAUSE 0x%08h enabled 0x%08h",
                                                     cause, irq_enable));
        end else begin
          ion_log::check(!drv.irq_at_ar, $sformatf("irq_o high with IRQ_CAUSE 0x%08h enabled 0x%08h",
                                                    cause, irq_enable));
        end
        if (cause[25] && !expect_error_causes) begin
          drv.read(RegError, data);
          ion_log::fail($sformatf("ERROR register set to 0x%08h", data));
          drv.write(RegError, data);
        end

        // Completion indices
        for (int r = 0; r < 8; r++) begin
          if (ring_used[r] && (cause[r] || round % 4 == 0)) begin
            drv.read(RegRingBase + r * RegRingStride + RingCplIdx, data);
            sb.note_cpl_idx(r, data[15:0]);
          end
        end

        // Halted rings resume
        for (int r = 0; r < 8; r++) begin
          if (ring_used[r] && cause[16+r]) begin
            drv.read(RegRingBase + r * RegRingStride + RingStatus, data);
            ion_log::check(expect_halts, $sformatf("ring %0d halted, status 0x%08h", r, data));
            $display("[%0d] ring %0d halted with status 0x%02h, resuming", sys.cycle, r, data);
            drv.write(RegRingBase + r * RegRingStride + RingStatus, 32'h1C);
          end
        end

        // Retire events
        if (cause[24] || round % 8 == 0) drain_events();
        if (cause != 0) drv.write(RegIrqCause, cause);
      end
      service_running = 0;
    endtask

    task drain_events();
      logic [31:0] count;
      logic [31:0] head;
      drv.read(RegEventCount, count);
      for (int i = 0; i < count[6:0]; i++) begin
        drv.read(RegEventHead, head);
        ion_log::check(head[31], $sformatf("EVENT_HEAD 0x%08h not valid with %0d events queued",
                                           head, count[6:0]));
        if (head[31]) sb.note_event(head[29:24], head[15:0]);
        drv.write(RegEventPop, 1);
      end
    endtask

    task start_service();
      service_on = 1;
      fork
        service();
      join_none
    endtask

    task stop_service();
      service_on = 0;
      while (service_running) @(posedge sys.clk);
    endtask

    // Wait for every posted job, then for idle
    task wait_done(longint unsigned limit = 4000000);
      logic [31:0] data;
      longint unsigned start;
      start = sys.cycle;
      sb.last_progress = sys.cycle;
      while (!sb.all_done()) begin
        repeat (100) @(posedge sys.clk);
        if (sys.cycle - sb.last_progress > progress_limit) begin
          $fatal(1, "no progress for %0d cycles with %0d jobs open", progress_limit,
                 sb.jobs.size() - sb.jobs_done);
        end
        if (sys.cycle - start > limit) $fatal(1, "jobs not done after %0d cycles", limit);
      end
      drv.poll(RegStatus, 32'h4, 32'h4, 100000, data);
      ion_log::check(data[12:8] == 0 && data[0] == 0, $sformatf("STATUS 0x%08h when idle", data));
      repeat (200) @(posedge sys.clk);
      stop_service();
      drain_events();
      for (int r = 0; r < 8; r++) begin
        if (ring_used[r]) begin
          drv.read(RegRingBase + r * RegRingStride + RingCplIdx, data);
          sb.note_cpl_idx(r, data[15:0]);
          ion_log::check(data[15:0] == 16'(prod[r]), $sformatf(
                         "ring %0d completion index %0d, %0d jobs posted", r, data[15:0], prod[r]));
          drv.read(RegRingBase + r * RegRingStride + RingCons, data);
          ion_log::check(data[15:0] == 16'(prod[r]), $sformatf(
                         "ring %0d consumer index %0d, %0d jobs posted", r, data[15:0], prod[r]));
        end
      end
    endtask

    // Bring up tables and rings for a run
    task bring_up(int rings, int tables, ref ion_version tabs[$]);
      logic [63:0] mask;
      irq_enable = rng.next() & 32'h03FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_rings(rings);
      mask = 0;
      tabs.delete();
      for (int t = 0; t < tables; t++) begin
        ion_version v;
        int table_id;
        table_id = (t * 9 + 5) % 64;
        v = random_version(table_id);
        stage(v);
        mask[table_id] = 1;
        tabs.push_back(v);
      end
      commit(mask);
    endtask

    // Post random jobs over the rings
    task random_jobs(int count, ion_version tabs[$], int unsigned bad_pct);
      for (int n = 0; n < count; n++) begin
        ion_job_stim js;
        ion_version v;
        ion_job_desc d;
        int r;
        v = tabs[rng.range(0, tabs.size() - 1)];
        js = new_job_stim(v.rows);
        js.srandom(rng.next());
        js.bad_index_pct = bad_pct ? rng.range(0, 1) : 0;
        js.long_bag_pct = bad_pct ? (rng.percent(5) ? 20 : 0) : 0;
        js.bad_offsets_pct = bad_pct ? 5 : 0;
        js.max_bags = rng.percent(20) ? 1 : 8;
        if (!js.randomize()) ion_log::fail("job randomize failed");
        d = place_job(js, v.table_id, v.dim);
        if (bad_pct && rng.percent(3)) d.mode = 3;
        do r = rng.range(0, 7); while (!ring_used[r]);
        post(r, d, rng.percent(70));
        if (n % 10 == 9) $display("[%0d] posted %0d jobs", sys.cycle, n + 1);
        if (rng.percent(30)) for (int q = 0; q < 8; q++) if (ring_used[q]) doorbell(q);
      end
      for (int q = 0; q < 8; q++) if (ring_used[q]) doorbell(q);
    endtask

    task random_jobs_then_flag(int count, ion_version tabs[$]);
      random_jobs(count, tabs, 0);
      posting_done = 1;
    endtask

    function void open_dump();
      sb.dump_fd = $fopen({out_dir, "/", test_name, ".dump"}, "w");
      if (sb.dump_fd == 0) ion_log::fail("cannot open the dump file");
      else $fwrite(sb.dump_fd, "test %s seed %0d\n", test_name, seed);
    endfunction

    // Tests

    task test_smoke();
      ion_version v;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      check_reset_values();
      irq_enable = 32'h0100_00FF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 2, 1);
      v = make_version(5, 64, 100, 128);
      stage(v);
      mask = 0;
      mask[5] = 1;
      commit(mask);
      sb.dump_version(v);
      start_service();
      js = new_job_stim(v.rows);
      js.mode = 0;
      js.fmt = 0;
      js.num_bags = 1;
      js.fixed_bag = 5;
      js.post_randomize();
      d = place_job(js, 5, 64);
      post(0, d);
      wait_done();
      sb.final_checks(1);
    endtask

    task test_random(int jobs, int unsigned bad_pct);
      ion_version tabs[$];
      axi.interleave_pct = 10;
      bring_up(8, 8, tabs);
      foreach (tabs[i]) sb.dump_version(tabs[i]);
      start_service();
      random_jobs(jobs, tabs, bad_pct);
      wait_done();
      sb.final_checks(1);
    endtask

    // One stimulus under several memory seeds gives the same bits
    task test_order();
      beat_t first[addr_t];
      ion_version tabs[$];
      int unsigned runs;
      runs = 3;
      for (int pass = 0; pass < runs; pass++) begin
        $display("[%0d] order pass %0d with memory seed %0d", sys.cycle, pass, seed * 100 + pass);
        if (pass != 0) reset_dut(10, 0);
        rng = new(seed);
        next_free = 48'h0B00_0000_0000;
        mem.clear();
        mem.gen_lo.delete();
        mem.gen_hi.delete();
        mem.gen_seed.delete();
        mem.gen_exp_lo.delete();
        mem.gen_exp_hi.delete();
        axi.reseed(seed * 100 + pass);
        axi.lat_min = 20 + 60 * pass;
        axi.lat_max = 300 + 100 * pass;
        axi.interleave_pct = 30 * pass;
        sb.results.delete();
        bring_up(8, 6, tabs);
        start_service();
        random_jobs(30, tabs, 1);
        wait_done();
        sb.final_checks(1);
        if (pass == 0) begin
          first = sb.results;
        end else begin
          int unsigned diff;
          diff = 0;
          ion_log::check(first.size() == sb.results.size(), $sformatf(
                         "pass %0d wrote %0d output beats, pass 0 wrote %0d", pass,
                         sb.results.size(), first.size()));
          foreach (first[a]) begin
            if (!sb.results.exists(a) || sb.results[a] !== first[a]) diff++;
          end
          ion_log::check(diff == 0, $sformatf("pass %0d: %0d output beats differ from pass 0",
                                              pass, diff));
          $display("[%0d] pass %0d: %0d output beats compared with pass 0, %0d differ", sys.cycle,
                   pass, first.size(), diff);
        end
      end
    endtask

    // Empty bags, large opposite values and rows across 4 KB
    task test_corners();
      ion_version v_big;
      ion_version v_page;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 2);
      setup_ring(3, 2, 1);

      // Rows of large values of both signs
      v_big = make_version(1, 64, 64, 128);
      for (int r = 0; r < 64; r++) begin
        for (int k = 0; k < 4; k++) begin
          beat_t beat;
          for (int e = 0; e < 16; e++) begin
            logic [7:0] ex;
            ex = (r % 4 == 3) ? 8'd120 : 8'(200 + (r * 7 + e) % 50);
            beat[e*16+:16] = {1'(r[0] ^ e[0] ^ k[0]), ex, 7'((r * 13 + e * 5) % 128)};
          end
          mem.write_beat(v_big.base + r * 128 + k * 32, beat);
        end
      end
      // Rows that cross a 4 KB page: D = 80 at a base just below the page
      v_page = make_version(2, 80, 300, 160, 112, 136, 4096 - 96);
      stage(v_big);
      stage(v_page);
      mask = 0;
      mask[1] = 1;
      mask[2] = 1;
      commit(mask);
      sb.dump_version(v_big);
      sb.dump_version(v_page);
      start_service();

      // Empty bags in every mode and format
      for (int mode = 0; mode < 3; mode++) begin
        for (int fmt = 0; fmt < 2; fmt++) begin
          js = new_job_stim(v_big.rows);
          js.mode = mode;
          js.fmt = fmt;
          js.num_bags = 3;
          js.fixed_bag = 0;
          js.post_randomize();
          js.bag_rows[1] = 9;
          js.offsets[2] = js.offsets[1] + 9;
          js.offsets[3] = js.offsets[2];
          js.num_indices = 9;
          js.indices = new[9];
          js.weights = new[9];
          foreach (js.indices[i]) begin
            js.indices[i] = rng.range(0, 63);
            js.weights[i] = 16'h3F80;
          end
          d = place_job(js, 1, 64);
          post(0, d);
        end
      end

      // Large opposite values over many rows, each mode
      for (int mode = 0; mode < 3; mode++) begin
        js = new_job_stim(v_big.rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags == 4;}) ion_log::fail("randomize failed");
        js.mode = mode;
        d = place_job(js, 1, 64);
        post(0, d);
      end

      // Rows across 4 KB
      for (int n = 0; n < 4; n++) begin
        js = new_job_stim(v_page.rows);
        js.srandom(rng.next());
        if (!js.randomize()) ion_log::fail("randomize failed");
        d = place_job(js, 2, 80);
        post(3, d);
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Reset with the read tracker full, then a register access in the first cycle
    task test_reset_outstanding();
      ion_version tabs[$];
      longint unsigned start;
      axi.lat_min = 3000;
      axi.lat_max = 4000;
      axi.ar_stall_pct = 0;
      bring_up(4, 4, tabs);
      branch_done = 0;
      fork
        begin
          start_service();
          fork
            random_jobs(12, tabs, 0);
          join_none
          start = sys.cycle;
          while (axi.row_reads_out < NumTags && sys.cycle - start < 60000) @(posedge sys.clk);
          $display("[%0d] %0d row reads outstanding, asserting reset", sys.cycle,
                   axi.row_reads_out);
          ion_log::check(axi.row_reads_out == NumTags, $sformatf(
                         "only %0d row reads outstanding before reset", axi.row_reads_out));
          disable fork;
          branch_done = 1;
        end
      join_none
      wait (branch_done);
      service_on = 0;
      service_running = 0;
      reset_dut(5, 1);
      axi.lat_min = 150;
      axi.lat_max = 300;
      check_reset_values();
      test_smoke_after_reset();
    endtask

    task test_smoke_after_reset();
      ion_version tabs[$];
      bring_up(2, 2, tabs);
      start_service();
      random_jobs(6, tabs, 0);
      wait_done();
      sb.final_checks(1);
    endtask

    // Reset at a random point of random traffic
    task test_reset_mid();
      ion_version tabs[$];
      bring_up(8, 6, tabs);
      branch_done = 0;
      fork
        begin
          start_service();
          fork
            random_jobs(40, tabs, 1);
          join_none
          repeat (rng.range(3000, 30000)) @(posedge sys.clk);
          $display("[%0d] reset in mid-traffic, %0d row reads outstanding, %0d jobs done",
                   sys.cycle, axi.row_reads_out, sb.jobs_done);
          disable fork;
          branch_done = 1;
        end
      join_none
      wait (branch_done);
      service_on = 0;
      service_running = 0;
      reset_dut(3, 1);
      check_reset_values();
      test_smoke_after_reset();
    endtask

    // A commit lands between two bags of one job
    task test_commit_between_bags();
      ion_version v_old;
      ion_version v_new;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      longint unsigned start;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 2, 1);
      v_old = make_version(7, 128, 2000, 256);
      stage(v_old);
      mask = 0;
      mask[7] = 1;
      commit(mask);
      start_service();
      js = new_job_stim(v_old.rows);
      js.mode = 0;
      js.fmt = 0;
      js.num_bags = 4;
      js.fixed_bag = 400;
      js.post_randomize();
      d = place_job(js, 7, 128);
      post(0, d);

      // Commit once the job is reading, so it was admitted before
      start = sys.cycle;
      while (axi.reads_accepted == 0 || sb.reads_seen.size() == 0) begin
        @(posedge sys.clk);
        if (sys.cycle - start > 100000) $fatal(1, "the job never started reading");
      end
      v_new = make_version(7, 128, 2000, 256);
      stage(v_new);
      commit(mask, 0);
      $display("[%0d] committed gen %0d while %0d output rows were written", sys.cycle, v_new.gen,
               sb.results.size() / 16);
      wait_done();
      sb.final_checks(1);
      ion_log::check(sb.event_seen.exists(7) && sb.event_seen[7].exists(v_old.gen),
                     "old version did not retire after the job");
    endtask

    // Commits at random times under traffic
    task test_commits();
      ion_version tabs[$];
      bring_up(8, 4, tabs);
      start_service();
      posting_done = 0;
      fork
        random_jobs_then_flag(50, tabs);
      join_none
      begin
        begin
          repeat (12) begin
            logic [63:0] mask;
            repeat (rng.range(500, 4000)) @(posedge sys.clk);
            mask = 0;
            for (int i = 0; i < tabs.size(); i++) begin
              if (rng.percent(50)) begin
                ion_version v;
                v = make_version(tabs[i].table_id, tabs[i].dim, tabs[i].rows, tabs[i].stride);
                stage(v);
                mask[tabs[i].table_id] = 1;
              end
            end
            $display("[%0d] commit of mask 0x%016h", sys.cycle, mask);
            commit(mask);
          end
        end
      end
      wait (posting_done);
      wait_done();
      sb.final_checks(1);
    endtask

    // Read and write errors on chosen ranges
    task test_errors();
      ion_version tabs[$];
      bring_up(8, 6, tabs);
      expect_halts = 1;

      // Row errors on some rows of two tables
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < 6; n++) begin
          addr_t a;
          a = tabs[i].base + addr_t'(rng.range(0, tabs[i].rows - 1)) * tabs[i].stride;
          errs.add(KindRow, a, a + 32, rng.percent(50) ? RespSlvErr : RespDecErr);
        end
      end

      // Descriptor error on one ring slot
      errs.add(KindDesc, ring_desc[2] + 64, ring_desc[2] + 128, RespSlvErr);
      start_service();
      for (int n = 0; n < 40; n++) begin
        ion_job_stim js;
        ion_version v;
        ion_job_desc d;
        int r;
        v = tabs[rng.range(0, tabs.size() - 1)];
        js = new_job_stim(v.rows);
        js.srandom(rng.next());
        js.bad_index_pct = 1;
        if (!js.randomize()) ion_log::fail("job randomize failed");
        d = place_job(js, v.table_id, v.dim);
        // Metadata and output errors on a few jobs
        if (rng.percent(15) && js.num_indices > 0) begin
          int unsigned e;
          e = rng.range(0, js.num_indices - 1);
          errs.add(KindMeta, d.index_addr + 4 * e, d.index_addr + 4 * e + 4, RespSlvErr);
        end else if (rng.percent(15)) begin
          errs.add(KindWrite, d.out_addr, d.out_addr + 32, RespSlvErr);
        end
        r = rng.range(0, 7);
        post(r, d);
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Abort a ring under traffic
    task test_abort();
      ion_version tabs[$];
      logic [31:0] data;
      bring_up(4, 4, tabs);
      start_service();
      random_jobs(30, tabs, 0);
      repeat (rng.range(2000, 8000)) @(posedge sys.clk);
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == 1 && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      $display("[%0d] aborting ring 1", sys.cycle);
      drv.write(RegRingBase + 1 * RegRingStride + RingCtrl, 32'h9);
      drv.poll(RegRingBase + 1 * RegRingStride + RingStatus, 1, 1, 200000, data);
      drv.write(RegRingBase + 1 * RegRingStride + RingCtrl, 32'h1);
      random_jobs(10, tabs, 0);
      wait_done();
      sb.final_checks(1);
    endtask

    // Row-data share of read-channel cycles
    task test_util();
      ion_version tabs[$];
      logic [63:0] mask;
      int unsigned lo;
      int unsigned hi;
      real util;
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
      for (int t = 0; t < 4; t++) begin
        ion_version v;
        v = make_version(t, 128, 50000, 256);
        stage(v);
        mask[t] = 1;
        tabs.push_back(v);
      end
      commit(mask);
      start_service();
      for (int n = 0; n < 160; n++) begin
        ion_job_stim js;
        ion_job_desc d;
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
        d = place_job(js, v.table_id, v.dim);
        post(n % 8, d, 0);
        if (n % 8 == 7) for (int r = 0; r < 8; r++) doorbell(r);
      end
      for (int r = 0; r < 8; r++) doorbell(r);
      wait_done();
      sb.final_checks(1);

      // Middle 80% of the row beats, away from the start and the tail
      lo = axi.row_beat_cycles.size() / 10;
      hi = axi.row_beat_cycles.size() * 9 / 10;
      util = real'(hi - lo) / real'(axi.row_beat_cycles[hi] - axi.row_beat_cycles[lo]);
      $display("utilization: %0d row beats in %0d read-channel cycles = %.1f%% (window: beats %0d to %0d of %0d)",
               hi - lo, axi.row_beat_cycles[hi] - axi.row_beat_cycles[lo], util * 100.0, lo, hi,
               axi.row_beat_cycles.size());
      ion_log::check(util >= 0.85, $sformatf("utilization %.1f%% below 85%%", util * 100.0));
    endtask

    // Bags built to cancel, for the error bound
    task test_cancel();
      ion_version v;
      logic [63:0] mask;
      irq_enable = 32'h0100_00FF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      v = make_version(9, 64, 4096, 128);
      // Row pairs of equal magnitude and opposite sign with small noise rows between
      for (int r = 0; r < 4096; r++) begin
        for (int k = 0; k < 4; k++) begin
          beat_t beat;
          for (int e = 0; e < 16; e++) begin
            longint unsigned h;
            h = mix64(longint'(r / 2) * 64 + k * 16 + e);
            if (r % 16 == 15) beat[e*16+:16] = {h[0], 8'(100 + h[15:8] % 20), h[22:16]};
            else beat[e*16+:16] = {1'(h[0] ^ r[0]), 8'(130 + h[15:8] % 24), h[22:16]};
          end
          mem.write_beat(v.base + r * 128 + k * 32, beat);
        end
      end
      stage(v);
      mask = 0;
      mask[9] = 1;
      commit(mask);
      sb.dump_version(v);
      start_service();
      for (int mode = 0; mode < 2; mode++) begin
        for (int n = 0; n < 2; n++) begin
          ion_job_stim js;
          ion_job_desc d;
          js = new_job_stim(v.rows);
          js.mode = mode;
          js.fmt = 0;
          js.num_bags = 2;
          js.fixed_bag = n == 0 ? 4096 : 1000;
          js.post_randomize();
          foreach (js.indices[i]) js.indices[i] = (i + n * 17) % 4096;
          d = place_job(js, 9, 64);
          foreach (js.indices[i]) mem.write32(d.index_addr + 4 * i, js.indices[i]);
          post(0, d);
        end
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // Run the test named on the command line
    task run();
      $display("test %s, seed %0d", test_name, seed);
      reset_dut(5, 0);
      open_dump();
      case (test_name)
        "smoke": test_smoke();
        "random": test_random(60, 1);
        "random_clean": test_random(40, 0);
        "order": test_order();
        "corners": test_corners();
        "reset_outstanding": test_reset_outstanding();
        "reset_mid": test_reset_mid();
        "commit_between_bags": test_commit_between_bags();
        "commits": test_commits();
        "errors": test_errors();
        "abort": test_abort();
        "util": test_util();
        "cancel": test_cancel();
        default: ion_log::fail({"unknown test ", test_name});
      endcase
      if (sb.dump_fd != 0) $fclose(sb.dump_fd);
      $display("test %s: %0d checks, max %0d row reads and %0d row beats outstanding",
               test_name, ion_log::checks, axi.max_row_reads_out, axi.max_row_beats_out);
      ion_log::check(ion_log::checks > 0, "the test made no checks");
      $display("%0d passed, %0d failed", ion_log::checks, ion_log::errors);
    endtask
  endclass

endpackage
