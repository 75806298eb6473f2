// Ionia-EMB top-level stimulus, environment and tests

package ion_env_pkg;

  import ion_pkg::*;
  import ion_ref_pkg::*;
  import ion_tb_pkg::*;

  // Table shape
  // Weights are drawn from uniform picks, because one simulator seeds dist constraints
  // from outside the object and so breaks replay of a seed
  class ion_table_stim;
    rand int unsigned dim_beats;
    rand int unsigned extra_pick;
    rand int unsigned rows;
    int unsigned extra_beats;
    int unsigned min_dim_beats = 4;
    int unsigned max_dim_beats = 16;
    int unsigned max_rows = 6000;

    constraint c_shape {
      dim_beats inside {[min_dim_beats : max_dim_beats]};
      extra_pick inside {[0 : 11]};
      rows inside {[16 : max_rows]};
    }

    function void post_randomize();
      extra_beats = (extra_pick < 6) ? 0 : (extra_pick - 6) / 2 + 1;
    endfunction
  endclass

  // Job shape; bags, indices and weights are filled after randomize
  class ion_job_stim;
    int unsigned mode;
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
    int unsigned big_max = MaxBag;
    int unsigned min_bag = 0;
    int unsigned max_bag = 200;
    int unsigned fixed_bag = 0;

    int unsigned bag_rows[];
    logic [31:0] offsets[];
    logic [31:0] indices[];
    logic [15:0] weights[];
    int unsigned num_indices;

    constraint c_job {
      fmt inside {[0 : 1]};
      num_bags inside {[1 : max_bags]};
    }

    // Sum, weighted sum and max in the ratio 4:4:2
    function void pre_randomize();
      int unsigned pick;
      pick = rng.range(0, 9);
      mode = (pick < 4) ? 0 : (pick < 8) ? 1 : 2;
    endfunction

    function void post_randomize();
      int unsigned total;
      int unsigned base;
      bag_rows = new[num_bags];
      total = 0;
      foreach (bag_rows[b]) begin
        if (fixed_bag != 0) bag_rows[b] = fixed_bag;
        else if (rng.percent(long_bag_pct)) bag_rows[b] = rng.range(MaxBag + 1, MaxBag + 40);
        else if (rng.percent(empty_bag_pct)) bag_rows[b] = 0;
        else if (rng.percent(big_bag_pct)) bag_rows[b] = rng.range(max_bag, big_max);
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
    int unsigned rung[8];
    int unsigned ring_weight[8];
    bit ring_used[8];
    int unsigned ring_rebases[8];

    // Tables
    ion_version pending_version[64];
    bit commit_pending;

    // Thread state
    bit posting_done;
    bit stop_posting;
    bit ring_closed[8];
    int unsigned job_bags_max = 6;
    int unsigned job_bag_rows_max = 120;
    int unsigned job_big_pct = 2;
    int unsigned job_big_max = 800;
    int unsigned job_count_scale = 1;
    bit hold_halted[8];
    logic [31:0] halt_status[8];
    logic [31:0] cause_seen;
    int unsigned prod_at_snapshot[8];
    int unsigned jobs_total;
    int unsigned bags_total;
    longint unsigned elements_total;
    bit commits_stop;
    bit commits_running;
    int unsigned commits_posted;
    int unsigned commits_applied;
    logic [5:0] ring_idx_regs[3] = '{RingProd, RingCons, RingCplIdx};
    int ring_fail_tables[2] = '{40, 13};
    bit service_on;
    bit service_running;
    longint unsigned progress_limit = 100000;

    // Build, accumulator probes and Q8 tables
    bit build_q;
    bit probes;
    int unsigned q8_pct;

    // Q8 row classes, in rows per thousand of a version
    int unsigned q8_cancel_pm = 40;
    int unsigned q8_extreme_pm = 20;
    int unsigned q8_zero_scale_pm = 15;
    int unsigned q8_subnormal_pm = 10;
    int unsigned q8_huge_pm = 1;
    int unsigned q8_nonfinite_pm = 1;

    function new(virtual ion_sys_if sys, virtual ion_mem_if mem_vif, virtual ion_reg_if reg_vif,
                 bit build_q = 0, bit probes = 0);
      this.sys = sys;
      this.mem_vif = mem_vif;
      this.reg_vif = reg_vif;
      this.build_q = build_q;
      this.probes = probes;
      if (!$value$plusargs("q8_pct=%d", q8_pct)) q8_pct = 0;
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("out=%s", out_dir)) out_dir = "";

      // Longer runs than the regression's
      void'($value$plusargs("job_scale=%d", job_count_scale));
      void'($value$plusargs("big_max=%d", job_big_max));
      void'($value$plusargs("bag_rows_max=%d", job_bag_rows_max));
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

    // Reset the engine and the memory together; a first-cycle read takes the register and the
    // value that it must return
    task reset_dut(int unsigned cycles, bit first_cycle_read, logic [15:0] first_addr = RegId,
                   logic [31:0] first_want = IdValue);
      @(posedge sys.clk);
      #2;
      sys.rst_n = 0;
      reg_vif.req <= '0;
      repeat (cycles) @(posedge sys.clk);
      forget_run();
      if (!first_cycle_read) begin
        @(posedge sys.clk);
        sys.rst_n <= 1;
        @(posedge sys.clk);
      end else begin
        first_cycle_access(first_addr, first_want);
      end
    endtask

    // Drop the host's and the scoreboard's view of the run that a reset ends
    function void forget_run();
      jobs_total += sb.jobs_done;
      bags_total += sb.bags_checked;
      elements_total += sb.elements_checked;
      sb.reset_state();
      axi.regions.delete();
      drv.read_lock = new(1);
      drv.write_lock = new(1);
      foreach (ring_used[r]) begin
        ring_used[r] = 0;
        prod[r] = 0;
        rung[r] = 0;
      end
      foreach (pending_version[t]) pending_version[t] = null;
      commit_pending = 0;
      stop_posting = 0;
      foreach (ring_closed[r]) begin
        ring_closed[r] = 0;
        hold_halted[r] = 0;
        halt_status[r] = 0;
      end
    endfunction

    // Present a register read in the first cycle after reset rises
    task first_cycle_access(logic [15:0] addr = RegId, logic [31:0] want = IdValue);
      longint unsigned rise;
      logic [31:0] data;
      logic [1:0] resp;
      @(posedge sys.clk);
      sys.rst_n <= 1;
      reg_vif.req.ar.addr <= addr;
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
      $display("[%0d] first read after reset, of 0x%04h, accepted %0d cycles after the rise",
               sys.cycle, addr, sys.cycle - rise);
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
      ion_log::check(data == want && resp == RespOkay, $sformatf(
                     "first read after reset of 0x%04h gave 0x%08h resp %0d, expected 0x%08h",
                     addr, data, resp, want));
    endtask

    // Check the reset values of the registers
    task check_reset_values();
      logic [31:0] data;
      $display("[%0d] checking the reset values of the registers", sys.cycle);
      drv.read(RegId, data);
      ion_log::check(data == 32'h494F_4E01, $sformatf("ID reads 0x%08h", data));
      drv.read(RegCaps, data);
      ion_log::check(data == {build_q, 31'h0010_4008}, $sformatf("CAPS reads 0x%08h in build %s",
                                                                 data, build_q ? "Q" : "S"));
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
      rung[r] = 0;
      ring_used[r] = 1;
      sb.set_ring(r, ring_desc[r], ring_size[r], ring_cpl[r]);
      drv.write(base + RingDescLo, ring_desc[r][31:0]);
      drv.write(base + RingDescHi, ring_desc[r][47:32]);
      drv.write(base + RingSize, size_log2);
      drv.write(base + RingCplLo, ring_cpl[r][31:0]);
      drv.write(base + RingCplHi, ring_cpl[r][47:32]);
      drv.write(base + RingWeight, weight);
      ring_weight[r] = weight;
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

    // Make a version with generated data in its own region; a Q8 version takes its codes from
    // generated bytes and has the last beat of every row written
    function ion_version make_version(int table_id, int unsigned dim, int unsigned rows,
                                      int unsigned stride, int unsigned exp_lo = 112,
                                      int unsigned exp_hi = 136, int unsigned page_offset = 0,
                                      int unsigned fmt = 0);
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
      v.fmt = fmt;
      v.base = alloc(longint'(rows) * stride + 8192) + page_offset;
      if (fmt == 1) begin
        mem.add_generated(v.base, v.base + longint'(rows) * stride, rng.next(), 0, 255);
        fill_q8_rows(v, rng.next());
      end else begin
        mem.add_generated(v.base, v.base + longint'(rows) * stride, rng.next(), exp_lo, exp_hi);
      end
      axi.add_region(table_id, v.gen, v.base, v.base + longint'(rows) * stride);
      return v;
    endfunction

    // A new version of a table with the shape and format of another
    function ion_version like_version(ion_version shape);
      return make_version(shape.table_id, shape.dim, shape.rows, shape.stride, 112, 136, 0,
                          shape.fmt);
    endfunction

    // Format of a new table: Q8 in q8_pct percent of tables, drawing no number when it is zero
    function int unsigned pick_fmt();
      if (q8_pct == 0) return 0;
      return rng.percent(q8_pct) ? 1 : 0;
    endfunction

    // Smallest stride of a row, in beats
    static function int unsigned min_stride_beats(int unsigned dim, int unsigned fmt);
      return (fmt == 1) ? dim / 32 + 1 : dim / 16;
    endfunction

    function ion_version random_version(int table_id);
      ion_table_stim ts;
      int unsigned fmt;
      ts = new();
      ts.srandom(rng.next());
      if (!ts.randomize()) ion_log::fail("table randomize failed");
      fmt = pick_fmt();
      return make_version(table_id, ts.dim_beats * 16, ts.rows,
                          (min_stride_beats(ts.dim_beats * 16, fmt) + ts.extra_beats) * 32, 112, 136,
                          rng.percent(30) ? 4096 - 32 * rng.range(1, 8) : 0, fmt);
    endfunction

    `include "ion_q8_rows.svh"

    // Write a staged descriptor
    task stage(ion_version v);
      logic [31:0] data;
      drv.write(RegStageBaseLo, v.base[31:0]);
      drv.write(RegStageBaseHi, v.base[47:32]);
      drv.write(RegStageRows, v.rows);
      drv.write(RegStageStride, v.stride);
      drv.write(RegStageDim, {11'b0, 1'(v.fmt), 3'b0, v.valid, 7'b0, 9'(v.dim)});
      drv.write(RegStageTable, v.table_id);
      drv.write(RegStageWrite, 1);
      pending_version[v.table_id] = v;
    endtask

    // Commit the staged versions of a mask and wait until the commit applies
    task commit(logic [63:0] mask, bit add_candidates = 1);
      logic [31:0] data;
      bit applied;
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
      commits_posted++;
      drv.poll(RegCommitStatus, 1, 0, 200000, data);
      commit_pending = 0;
      applied = !data[0];
      sb.cov.commit_applied(job_streaming(mask));
      for (int t = 0; t < 64; t++) begin
        if (mask[t] && pending_version[t] != null) begin
          drv.write(RegTableSelect, t);
          drv.read(RegTableState, data);
          ion_log::check(data[15:0] == 16'(pending_version[t].gen) &&
                         data[16] == pending_version[t].valid && !data[17] &&
                         data[18] == (pending_version[t].valid && pending_version[t].fmt == 1),
                         $sformatf(
                         "TABLE_STATE of table %0d reads 0x%08h after gen %0d (valid %0d, format %0d) committed",
                         t, data, pending_version[t].gen, pending_version[t].valid,
                         pending_version[t].fmt));
          if (data[15:0] != 16'(pending_version[t].gen)) applied = 0;
          pending_version[t] = null;
        end
      end
      if (applied) commits_applied++;
    endtask

    // A job of a masked table has written a bag and is not complete
    function bit job_streaming(logic [63:0] mask);
      foreach (sb.jobs[k]) begin
        if (!sb.jobs[k].done && sb.jobs[k].out_beats.size() != 0 &&
            mask[sb.jobs[k].cand[0].desc.table_id]) return 1;
      end
      return 0;
    endfunction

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
      js.max_bag = job_bag_rows_max;
      js.big_bag_pct = job_big_pct;
      js.big_max = job_big_max;
      return js;
    endfunction

    // Stimulus of a job of a given shape, every bag bag_rows long unless bag_rows is zero
    function ion_job_stim fixed_job_stim(int unsigned table_rows, int unsigned mode,
                                         int unsigned fmt, int unsigned num_bags,
                                         int unsigned bag_rows);
      ion_job_stim js;
      js = new_job_stim(table_rows);
      js.mode = mode;
      js.fmt = fmt;
      js.num_bags = num_bags;
      js.fixed_bag = bag_rows;
      js.post_randomize();
      return js;
    endfunction

    // Post one job on a ring once its completion slot is free
    task post(int r, ion_job_desc d, bit ring_now = 1, bit abort_ok = 0, bit skip_if_closed = 0);
      ion_version cands[$];
      longint unsigned start;
      addr_t desc_addr;
      // Ring the posted jobs first, because only their completions free the slot
      start = sys.cycle;
      if (prod[r] - sb.last_cpl_idx[r] >= ring_size[r] && rung[r] != prod[r]) doorbell(r);
      while (prod[r] - sb.last_cpl_idx[r] >= ring_size[r]) begin
        if (stop_posting || (ring_closed[r] && skip_if_closed)) return;
        repeat (50) @(posedge sys.clk);
        if (sys.cycle - start > progress_limit) begin
          report_stall();
          $fatal(1, "ring %0d: no completion slot free after %0d cycles, %0d completed of %0d",
                 r, progress_limit, sb.last_cpl_idx[r], prod[r]);
        end
      end
      if (ring_closed[r] && skip_if_closed) return;
      desc_addr = ring_desc[r] + (prod[r] % ring_size[r]) * 64;
      d.store(mem, desc_addr, rng.next());
      candidates(d.table_id, cands);
      void'(sb.add_job(r, prod[r], errs, cands, abort_ok));
      prod[r]++;
      if (ring_now) doorbell(r);
    endtask

    task doorbell(int r);
      rung[r] = prod[r];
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
            bit noted;
            read_cpl_idx(r, data, noted);
          end
        end

        // Halted rings resume, unless the test resumes them itself
        for (int r = 0; r < 8; r++) begin
          if (ring_used[r] && cause[16+r]) begin
            drv.read(RegRingBase + r * RegRingStride + RingStatus, data);
            ion_log::check(expect_halts, $sformatf("ring %0d halted, status 0x%08h", r, data));
            halt_status[r] |= data;
            if (hold_halted[r]) begin
              $display("[%0d] ring %0d halted with status 0x%02h, left halted", sys.cycle, r, data);
            end else begin
              $display("[%0d] ring %0d halted with status 0x%02h, resuming", sys.cycle, r, data);
              drv.write(RegRingBase + r * RegRingStride + RingStatus, 32'h1C);
            end
          end
        end
        cause_seen |= cause;

        // Retire events
        if (cause[24] || round % 8 == 0) drain_events();
        if (cause != 0) drv.write(RegIrqCause, cause);
      end
      service_running = 0;
    endtask

    // Read a ring's completion index for the scoreboard
    // An accepted rebase zeroes the index, and a read that a rebase overtakes can return that zero
    // before the test restarts the ring in the scoreboard, so such a read is not noted.
    task read_cpl_idx(int r, output logic [31:0] data, output bit noted);
      int unsigned rebases;
      rebases = ring_rebases[r];
      drv.read(ring_reg(r, RingCplIdx), data);
      noted = ring_used[r] && ring_rebases[r] == rebases;
      if (noted) sb.note_cpl_idx(r, data[15:0]);
    endtask

    // Take a ring from the service while a rebase restarts its indices
    function void ring_out(int r);
      ring_used[r] = 0;
      ring_rebases[r]++;
    endfunction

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

    // Print what the engine and the memory hold when the run stalls
    task report_stall();
      logic [31:0] data;
      int unsigned reads;
      reads = 0;
      foreach (axi.pending[id]) reads += axi.pending[id].size();
      $display("[%0d] stall: %0d reads pending in memory (%0d row reads), %0d writes waiting for data, %0d responses queued",
               sys.cycle, reads, axi.row_reads_out, axi.aw_q.size(), axi.b_q.size());
      drv.read(RegStatus, data);
      $display("STATUS 0x%08h", data);
      drv.read(RegCommitStatus, data);
      $display("COMMIT_STATUS 0x%08h", data);
      for (int r = 0; r < 8; r++) begin
        if (!ring_used[r]) continue;
        $write("ring %0d:", r);
        foreach (ring_idx_regs[i]) begin
          drv.read(ring_reg(r, ring_idx_regs[i]), data);
          $write(" 0x%02h=%0d", ring_idx_regs[i], data[15:0]);
        end
        drv.read(ring_reg(r, RingStatus), data);
        $display(" status 0x%02h, %0d posted, %0d completions seen", data, prod[r], sb.next_cpl[r]);
      end
      foreach (sb.jobs[k]) begin
        if (!sb.jobs[k].done) begin
          $display("open job: ring %0d index %0d, %0d output beats written, %0d output writes open",
                   sb.jobs[k].ring, sb.jobs[k].index, sb.jobs[k].out_beats.size(),
                   sb.jobs[k].out_writes_open);
        end
      end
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
          report_stall();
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
      for (int n = 0; n < count && !stop_posting; n++) begin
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
        js.max_bags = rng.percent(20) ? 1 : job_bags_max;
        if (!js.randomize()) ion_log::fail("job randomize failed");
        d = place_job(js, v.table_id, v.dim);
        if (bad_pct && rng.percent(3)) d.mode = 3;
        do r = rng.range(0, 7); while (!ring_used[r] || ring_closed[r]);
        post(r, d, rng.percent(70), 0, 1);
        if (n % 10 == 9) $display("[%0d] posted %0d jobs", sys.cycle, n + 1);
        if (rng.percent(30) && !stop_posting) begin
          for (int q = 0; q < 8; q++) if (ring_used[q] && !ring_closed[q]) doorbell(q);
        end
      end
      if (!stop_posting) for (int q = 0; q < 8; q++) if (ring_used[q] && !ring_closed[q]) doorbell(q);
    endtask

    // Post jobs in a thread of their own; stop_posting ends it after its current access
    task start_posting(int count, ion_version tabs[$], int unsigned bad_pct);
      posting_done = 0;
      stop_posting = 0;
      fork
        posting_thread(count, tabs, bad_pct);
      join_none
    endtask

    task posting_thread(int count, ion_version tabs[$], int unsigned bad_pct);
      random_jobs(count, tabs, bad_pct);
      posting_done = 1;
    endtask

    task stop_posting_wait();
      stop_posting = 1;
      while (!posting_done) @(posedge sys.clk);
    endtask

    // Write the dump only into the folder named by +out
    function void open_dump();
      if (out_dir == "") begin
        $display("no +out folder given, so no dump is written");
        return;
      end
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
      js = fixed_job_stim(v.rows, 0, 0, 1, 5);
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
        random_jobs(10 * job_count_scale, tabs, 1);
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
          js = fixed_job_stim(v_big.rows, mode, fmt, 3, 0);

          // Make bags 0 and 2 empty around a 9-row bag
          js.bag_rows[0] = 0;
          js.bag_rows[1] = 9;
          js.bag_rows[2] = 0;
          js.offsets[1] = js.offsets[0];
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
        js.big_bag_pct = 0;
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
      logic [63:0] mask;
      longint unsigned start;
      axi.lat_min = 3000;
      axi.lat_max = 4000;
      axi.ar_stall_pct = 0;

      // Use rows of four beats, so that 128 reads fit in the 512-beat buffer
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_rings(4);
      mask = 0;
      for (int t = 0; t < 3; t++) begin
        ion_version v;
        v = make_version(20 + t, 64, 4000, 128, 112, 136, 0, pick_fmt());
        stage(v);
        mask[20+t] = 1;
        tabs.push_back(v);
      end
      commit(mask);
      start_service();
      start_posting(12, tabs, 0);
      start = sys.cycle;
      while (axi.row_reads_out < NumTags && sys.cycle - start < 60000) @(posedge sys.clk);
      $display("[%0d] %0d row reads outstanding", sys.cycle, axi.row_reads_out);
      ion_log::check(axi.row_reads_out == NumTags, $sformatf(
                     "only %0d row reads outstanding before reset", axi.row_reads_out));
      stop_posting_wait();
      stop_service();
      $display("[%0d] asserting reset with %0d row reads outstanding", sys.cycle,
               axi.row_reads_out);
      ion_log::check(axi.row_reads_out > NumTags / 2, $sformatf(
                     "only %0d row reads outstanding at reset", axi.row_reads_out));
      reset_dut(5, 1);
      axi.lat_min = 150;
      axi.lat_max = 300;
      check_reset_values();
      test_smoke_after_reset();
    endtask

    task test_smoke_after_reset();
      ion_version tabs[$];
      $display("[%0d] traffic after reset", sys.cycle);
      bring_up(2, 2, tabs);
      start_service();
      random_jobs(6 * job_count_scale, tabs, 0);
      wait_done();
      sb.final_checks(1);
    endtask

    // Reset at a random point of random traffic
    task test_reset_mid();
      ion_version tabs[$];
      bring_up(8, 6, tabs);
      start_service();
      start_posting(40, tabs, 1);
      repeat (rng.range(3000, 30000)) @(posedge sys.clk);
      stop_posting_wait();
      stop_service();
      $display("[%0d] reset in mid-traffic, %0d row reads outstanding, %0d jobs done",
               sys.cycle, axi.row_reads_out, sb.jobs_done);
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
      js = fixed_job_stim(v_old.rows, 0, 0, 4, 400);
      d = place_job(js, 7, 128);
      post(0, d);

      // Commit once bag 0 is written, so the job was admitted before and has bags to go
      start = sys.cycle;
      while (sb.results.size() < 16) begin
        @(posedge sys.clk);
        if (sys.cycle - start > 100000) $fatal(1, "bag 0 was never written");
      end
      v_new = make_version(7, 128, 2000, 256);
      stage(v_new);
      commit(mask, 0);
      $display("[%0d] committed gen %0d with %0d of 4 output rows written", sys.cycle, v_new.gen,
               sb.results.size() / 16);
      ion_log::check(sb.results.size() / 16 >= 1 && sb.results.size() / 16 < 4, $sformatf(
                     "the commit did not land between two bags: %0d rows written",
                     sb.results.size() / 16));

      // A job posted after the commit reads the new version
      js = fixed_job_stim(v_new.rows, 1, 1, 2, 30);
      d = place_job(js, 7, 128);
      post(0, d);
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
      start_posting(20 * job_count_scale, tabs, 0);
      repeat (7 * job_count_scale) begin
        logic [63:0] mask;
        repeat (rng.range(500, 4000)) @(posedge sys.clk);
        mask = 0;
        for (int i = 0; i < tabs.size(); i++) begin
          if (rng.percent(50)) begin
            ion_version v;
            v = like_version(tabs[i]);
            stage(v);
            mask[tabs[i].table_id] = 1;
          end
        end
        $display("[%0d] commit of mask 0x%016h", sys.cycle, mask);
        commit(mask);
      end
      while (!posting_done) @(posedge sys.clk);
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
      for (int n = 0; n < 14 * job_count_scale; n++) begin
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
      random_jobs(16 * job_count_scale, tabs, 0);
      repeat (rng.range(2000, 8000)) @(posedge sys.clk);
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == 1 && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      $display("[%0d] aborting ring 1", sys.cycle);
      drv.write(RegRingBase + 1 * RegRingStride + RingCtrl, 32'h9);
      drv.poll(RegRingBase + 1 * RegRingStride + RingStatus, 1, 1, 200000, data);
      drv.write(RegRingBase + 1 * RegRingStride + RingCtrl, 32'h1);
      random_jobs(6 * job_count_scale, tabs, 0);
      wait_done();
      sb.final_checks(1);
    endtask

    // Row-data share of read-channel cycles
    // Both passes post the same 72 jobs on the same memory seed. A pass runs for about 175,000
    // cycles, so the commit pass applies over 80 commits at the default period.
    task test_util();
      real util_plain;
      real util_commits;
      int unsigned period;
      int unsigned min_commits;
      int unsigned plain_signature;
      int unsigned commits_signature;
      int unsigned window_commits;
      if (!$value$plusargs("commit_period=%d", period)) period = 2000;
      if (!$value$plusargs("util_min_commits=%d", min_commits)) min_commits = 60;
      util_pass(0, util_plain, plain_signature, window_commits);
      $display("[%0d] utilization without commits %.2f%%", sys.cycle, util_plain * 100.0);

      // Run the same stimulus and memory timing again, with commits
      reset_dut(10, 0);
      util_pass(period, util_commits, commits_signature, window_commits);
      $display("utilization: %.2f%% without commits, %.2f%% with a commit every %0d cycles (%0d posted, %0d applied, %0d in the window)",
               util_plain * 100.0, util_commits * 100.0, period, commits_posted, commits_applied,
               window_commits);
      ion_log::check(plain_signature == commits_signature, $sformatf(
                     "job stimulus differs between the passes (signature 0x%08h, then 0x%08h)",
                     plain_signature, commits_signature));
      ion_log::check(util_plain >= 0.85, $sformatf("utilization %.2f%% below 85%%",
                                                   util_plain * 100.0));
      ion_log::check(util_plain - util_commits <= 0.02, $sformatf(
                     "commits cost %.2f points of utilization, more than 2", (util_plain - util_commits) * 100.0));
      ion_log::check(commits_posted > 0 && commits_applied == commits_posted, $sformatf(
                     "%0d commits posted, %0d applied", commits_posted, commits_applied));
      ion_log::check(commits_applied >= min_commits, $sformatf(
                     "%0d commits applied, fewer than the %0d that the comparison needs",
                     commits_applied, min_commits));
    endtask

    // One utilization run; a nonzero period commits one table that often
    task util_pass(int unsigned period, output real util, output int unsigned signature,
                   output int unsigned window_commits);
      ion_version tabs[$];
      logic [63:0] mask;
      int unsigned lo;
      int unsigned hi;
      int unsigned jobs;
      longint unsigned commit_cycles[$];
      bit watch_commits;
      if (!$value$plusargs("util_jobs=%d", jobs)) jobs = 72;
      rng = new(seed);
      next_free = 48'h0C00_0000_0000;
      mem.clear();
      mem.gen_lo.delete();
      mem.gen_hi.delete();
      mem.gen_seed.delete();
      mem.gen_exp_lo.delete();
      mem.gen_exp_hi.delete();
      axi.reseed(seed * 100 + 1);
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
      for (int t = 0; t < 4; t++) begin
        ion_version v;
        v = make_version(t, 128, 50000, 256);
        stage(v);
        mask[t] = 1;
        tabs.push_back(v);
      end
      commit(mask);
      start_service();
      commits_posted = 0;
      commits_applied = 0;
      signature = 0;
      for (int n = 0; n < jobs; n++) begin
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
        signature = signature * 31 + js.num_bags;
        foreach (js.indices[i]) signature = signature * 31 + js.indices[i];
        d = place_job(js, v.table_id, v.dim);
        post(n % 8, d, 0);
        if (n % 8 == 7) for (int r = 0; r < 8; r++) doorbell(r);
      end

      // Start the commits once the stimulus is drawn, so that their versions take no random
      // numbers from it
      if (period != 0) start_commits(period, tabs);
      watch_commits = 1;
      fork
        begin
          int unsigned seen;
          seen = 0;
          while (watch_commits) begin
            @(posedge sys.clk);
            if (commits_applied != seen) begin
              seen = commits_applied;
              commit_cycles.push_back(sys.cycle);
            end
          end
        end
      join_none
      for (int r = 0; r < 8; r++) doorbell(r);
      while (!sb.all_done()) repeat (100) @(posedge sys.clk);
      if (period != 0) stop_commits();
      watch_commits = 0;
      wait_done();
      sb.final_checks(1);

      // Middle 80% of the row beats, away from the start and the tail
      lo = axi.row_beat_cycles.size() / 10;
      hi = axi.row_beat_cycles.size() * 9 / 10;
      util = real'(hi - lo) / real'(axi.row_beat_cycles[hi] - axi.row_beat_cycles[lo]);
      window_commits = 0;
      foreach (commit_cycles[i]) begin
        if (commit_cycles[i] >= axi.row_beat_cycles[lo] && commit_cycles[i] <= axi.row_beat_cycles[hi]) begin
          window_commits++;
        end
      end
      $display("[%0d] %0d row beats in %0d read-channel cycles = %.2f%% (window: beats %0d to %0d of %0d, cycles %0d to %0d, %0d commits)",
               sys.cycle, hi - lo, axi.row_beat_cycles[hi] - axi.row_beat_cycles[lo],
               util * 100.0, lo, hi, axi.row_beat_cycles.size(), axi.row_beat_cycles[lo],
               axi.row_beat_cycles[hi], window_commits);
    endtask

    // Commit one table of the list every period cycles, in a thread of its own
    task start_commits(int unsigned period, ion_version tabs[$]);
      commits_stop = 0;
      commits_running = 1;
      fork
        commit_thread(period, tabs);
      join_none
    endtask

    task commit_thread(int unsigned period, ion_version tabs[$]);
      longint unsigned next;
      int unsigned k;
      next = sys.cycle + period;
      k = 0;
      while (!commits_stop) begin
        ion_version v;
        ion_version shape;
        logic [63:0] mask;
        while (sys.cycle < next && !commits_stop) @(posedge sys.clk);
        if (commits_stop) break;
        ion_log::check(sys.cycle < next + period / 2, $sformatf(
                       "commit thread %0d cycles behind its schedule", sys.cycle - next));
        next += period;
        shape = tabs[k % tabs.size()];
        v = like_version(shape);
        stage(v);
        mask = 0;
        mask[shape.table_id] = 1;
        commit(mask);
        k++;
      end
      commits_running = 0;
    endtask

    task stop_commits();
      commits_stop = 1;
      while (commits_running) @(posedge sys.clk);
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
          js = fixed_job_stim(v.rows, mode, 0, 1, n == 0 ? 4096 : 300);
          foreach (js.indices[i]) js.indices[i] = (i + n * 17) % 4096;
          d = place_job(js, 9, 64);
          foreach (js.indices[i]) mem.write32(d.index_addr + 4 * i, js.indices[i]);
          post(0, d);
        end
      end
      wait_done();
      sb.final_checks(1);
    endtask

    function logic [15:0] ring_reg(int r, logic [5:0] offset);
      return RegRingBase + 16'(r) * RegRingStride + 16'(offset);
    endfunction

    // Completions seen and jobs posted per ring
    function void snapshot_done(ref int unsigned done[8]);
      foreach (done[r]) begin
        done[r] = sb.next_cpl[r];
        prod_at_snapshot[r] = prod[r];
      end
    endfunction

    // Every other ring that had jobs open at the snapshot completed some since
    task check_others_ran(int except, int unsigned done_before[8], string what);
      int unsigned total;
      bit stalled;
      total = 0;
      stalled = 0;
      for (int r = 0; r < 8; r++) begin
        if (r == except || !ring_used[r]) continue;
        if (prod_at_snapshot[r] > done_before[r] && sb.next_cpl[r] == done_before[r]) stalled = 1;
      end
      if (stalled) report_stall();
      for (int r = 0; r < 8; r++) begin
        if (r == except || !ring_used[r]) continue;
        total += sb.next_cpl[r] - done_before[r];
        if (prod_at_snapshot[r] > done_before[r]) begin
          ion_log::check(sb.next_cpl[r] > done_before[r], $sformatf(
                         "ring %0d completed nothing during the %s, %0d jobs open", r, what,
                         prod_at_snapshot[r] - done_before[r]));
        end
      end
      $display("[%0d] other rings completed %0d jobs during the %s", sys.cycle, total, what);
    endtask

    // Wait until every job posted on a ring has completed
    task wait_ring_done(int r);
      logic [31:0] data;
      longint unsigned start;
      start = sys.cycle;
      while (sb.next_cpl[r] != prod[r]) begin
        repeat (50) @(posedge sys.clk);
        if (sys.cycle - start > progress_limit) begin
          foreach (ring_idx_regs[i]) begin
            drv.read(ring_reg(r, ring_idx_regs[i]), data);
            $display("ring %0d register 0x%02h reads 0x%08h", r, ring_idx_regs[i], data);
          end
          drv.read(ring_reg(r, RingStatus), data);
          $fatal(1, "ring %0d: %0d of %0d jobs completed, status 0x%08h", r, sb.next_cpl[r],
                 prod[r], data);
        end
      end
    endtask

    // Hold one ring stopped until the others have completed a full round-robin round of jobs
    // beyond the job slots and the queue, then check that each of them took part
    task run_window(int except, int unsigned min_cycles, string what);
      int unsigned done_before[8];
      int unsigned need;
      int unsigned got;
      longint unsigned start;
      snapshot_done(done_before);
      need = NumJobs + DescQueueDepth;
      for (int r = 0; r < 8; r++) begin
        if (r != except && ring_used[r]) need += (ring_weight[r] == 0) ? 1 : ring_weight[r];
      end
      start = sys.cycle;
      do begin
        repeat (100) @(posedge sys.clk);
        got = 0;
        for (int r = 0; r < 8; r++) begin
          if (r != except && ring_used[r]) got += sb.next_cpl[r] - done_before[r];
        end
      end while ((got < need || sys.cycle - start < min_cycles) && sys.cycle - start < 40000);
      ion_log::check(got >= need, $sformatf(
                     "other rings completed only %0d of %0d jobs in %0d cycles during the %s", got,
                     need, sys.cycle - start, what));
      check_others_ran(except, done_before, what);
    endtask

    // Wait until the service has seen a cause bit
    task wait_cause(int bit_index, string what);
      longint unsigned start;
      start = sys.cycle;
      while (!cause_seen[bit_index] && sys.cycle - start < 5000) @(posedge sys.clk);
      ion_log::check(cause_seen[bit_index], $sformatf("IRQ_CAUSE[%0d] never set after the %s",
                                                      bit_index, what));
    endtask

    // Commit a table again without a staging write, which removes it
    task remove_table(int table_id);
      ion_version v;
      logic [63:0] mask;
      v = new();
      v.table_id = table_id;
      v.gen = sb.requested_gen[table_id] + 1;
      v.valid = 0;
      pending_version[table_id] = v;
      mask = 0;
      mask[table_id] = 1;
      commit(mask);
    endtask

    // Use small tables and short jobs on every ring, so that each ring completes often
    task ring_ops_bring_up(ref ion_version tabs[$]);
      logic [63:0] mask;
      irq_enable = 32'h03FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      for (int r = 0; r < 8; r++) setup_ring(r, 4, rng.range(1, 4));
      mask = 0;
      tabs.delete();
      for (int t = 0; t < 3; t++) begin
        ion_version v;
        v = make_version(30 + t, t == 2 ? 128 : 64, 3000, t == 2 ? 256 : 128);
        stage(v);
        mask[30+t] = 1;
        tabs.push_back(v);
      end
      commit(mask);
      job_bags_max = 2;
      job_bag_rows_max = 30;
      job_big_pct = 0;
    endtask

    // Pause, drain, abort, reweight, rebase and resize single rings while the others run
    task test_ring_ops();
      ion_version tabs[$];
      logic [31:0] data;
      logic [31:0] cons_a;
      logic [31:0] cons_b;
      logic [31:0] old_size;
      logic [31:0] old_desc;
      expect_error_causes = 1;
      ring_ops_bring_up(tabs);
      start_service();
      start_posting(100000, tabs, 0);
      repeat (2000) @(posedge sys.clk);

      // Pause ring 2: fetch stops, the others keep completing
      $display("[%0d] pausing ring 2", sys.cycle);
      ring_closed[2] = 1;
      drv.write(ring_reg(2, RingCtrl), 32'h3);
      drv.write(ring_reg(4, RingWeight), 32'hF);
      ring_weight[4] = 15;
      repeat (1000) @(posedge sys.clk);
      drv.read(ring_reg(2, RingCons), cons_a);

      // Post two jobs in the pause where the ring has room, so that fetch has work to hold back
      if (prod[2] - sb.last_cpl_idx[2] + 2 <= ring_size[2]) begin
        for (int n = 0; n < 2; n++) begin
          ion_job_stim js;
          ion_job_desc d;
          js = new_job_stim(tabs[n].rows);
          js.srandom(rng.next());
          if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
          d = place_job(js, tabs[n].table_id, tabs[n].dim);
          post(2, d);
        end
      end
      run_window(2, 3000, "pause of ring 2");
      doorbell(2);
      drv.read(ring_reg(2, RingProd), data);
      ion_log::check(data[15:0] == 16'(prod[2]), $sformatf(
                     "ring 2 producer index %0d after a doorbell in pause, %0d written", data[15:0],
                     prod[2]));
      drv.read(ring_reg(2, RingCons), cons_b);
      $display("[%0d] ring 2 paused: consumer %0d then %0d, producer %0d", sys.cycle,
               cons_a[15:0], cons_b[15:0], prod[2]);
      ion_log::check(cons_b[15:0] == cons_a[15:0], $sformatf(
                     "ring 2 consumer index moved from %0d to %0d while paused", cons_a[15:0],
                     cons_b[15:0]));
      ion_log::check(16'(prod[2]) != cons_a[15:0], "ring 2 had nothing posted to hold back");
      drv.write(ring_reg(2, RingCtrl), 32'h1);
      ring_closed[2] = 0;

      // Drain ring 3: idle and drained once its fetched jobs complete
      $display("[%0d] draining ring 3", sys.cycle);
      ring_closed[3] = 1;
      cause_seen = 0;
      drv.write(ring_reg(4, RingWeight), 32'h2);
      ring_weight[4] = 2;
      drv.write(ring_reg(3, RingCtrl), 32'h5);
      drv.poll(ring_reg(3, RingStatus), 32'h3, 32'h3, 100000, data);
      drv.read(ring_reg(3, RingCons), cons_a);
      drv.read(ring_reg(3, RingCplIdx), data);
      ion_log::check(data[15:0] == cons_a[15:0], $sformatf(
                     "ring 3 drained with consumer %0d and completion index %0d", cons_a[15:0],
                     data[15:0]));
      wait_cause(8 + 3, "drain of ring 3");
      run_window(3, 2000, "drain of ring 3");
      drv.read(ring_reg(3, RingCons), cons_b);
      ion_log::check(cons_b[15:0] == cons_a[15:0], "ring 3 fetched while draining");
      drv.write(ring_reg(3, RingCtrl), 32'h1);
      ring_closed[3] = 0;

      // Abort ring 1: its open jobs may complete as aborted
      $display("[%0d] aborting ring 1", sys.cycle);
      ring_closed[1] = 1;
      cause_seen = 0;
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == 1 && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      drv.write(ring_reg(1, RingCtrl), 32'h9);
      drv.poll(ring_reg(1, RingStatus), 32'h1, 32'h1, 100000, data);
      drv.read(ring_reg(1, RingCons), cons_a);
      drv.read(ring_reg(1, RingCplIdx), data);
      ion_log::check(data[15:0] == cons_a[15:0], $sformatf(
                     "ring 1 idle after abort with consumer %0d and completion index %0d",
                     cons_a[15:0], data[15:0]));
      wait_cause(8 + 1, "abort of ring 1");
      run_window(1, 2000, "abort of ring 1");
      drv.read(ring_reg(1, RingCons), cons_b);
      ion_log::check(cons_b[15:0] == cons_a[15:0], "ring 1 fetched while aborting");
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == 1 && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      drv.write(ring_reg(1, RingCtrl), 32'h1);
      ring_closed[1] = 0;

      // Try a rebase and a resize of an enabled ring, which are refused
      $display("[%0d] rebasing ring 5", sys.cycle);
      drv.read(ring_reg(5, RingSize), old_size);
      drv.read(ring_reg(5, RingDescLo), old_desc);
      drv.write(ring_reg(5, RingSize), old_size ^ 32'h1);
      drv.write(ring_reg(5, RingDescLo), old_desc + 32'h1000);
      drv.read(ring_reg(5, RingSize), data);
      ion_log::check(data == old_size, $sformatf("RING_SIZE of enabled ring 5 changed to 0x%08h",
                                                 data));
      drv.read(ring_reg(5, RingDescLo), data);
      ion_log::check(data == old_desc, $sformatf("RING_DESC_LO of enabled ring 5 changed to 0x%08h",
                                                 data));
      drv.read(ring_reg(5, RingStatus), data);
      ion_log::check(data[5], $sformatf("RING_STATUS of ring 5 0x%08h after a refused rebase", data));
      drv.read(RegError, data);
      ion_log::check(data[3], $sformatf("ERROR 0x%08h after a refused rebase", data));
      drv.write(ring_reg(5, RingStatus), 32'h20);
      drv.write(RegError, 32'h8);
      drv.read(ring_reg(5, RingStatus), data);
      ion_log::check(!data[5], $sformatf("RING_STATUS[5] of ring 5 not cleared: 0x%08h", data));

      // Let ring 5 finish, disable it, and rebase and resize it
      ring_closed[5] = 1;
      repeat (200) @(posedge sys.clk);
      doorbell(5);
      wait_ring_done(5);
      drv.write(ring_reg(5, RingCtrl), 32'h0);
      drv.poll(ring_reg(5, RingStatus), 32'h1, 32'h1, 100000, data);

      // Keep the service off the ring while its indices restart
      ring_out(5);
      ring_size[5] = 1 << 5;
      ring_desc[5] = alloc(ring_size[5] * 64, 64);
      ring_cpl[5] = alloc(ring_size[5] * 32, 32);
      drv.write(ring_reg(5, RingDescLo), ring_desc[5][31:0]);
      drv.write(ring_reg(5, RingDescHi), ring_desc[5][47:32]);
      drv.write(ring_reg(5, RingSize), 5);
      drv.write(ring_reg(5, RingCplLo), ring_cpl[5][31:0]);
      drv.write(ring_reg(5, RingCplHi), ring_cpl[5][47:32]);
      drv.read(ring_reg(5, RingSize), data);
      ion_log::check(data == 5, $sformatf("RING_SIZE of disabled ring 5 reads 0x%08h", data));
      drv.read(ring_reg(5, RingDescLo), data);
      ion_log::check(data == ring_desc[5][31:0], $sformatf("RING_DESC_LO of ring 5 reads 0x%08h",
                                                           data));
      foreach (ring_idx_regs[i]) begin
        drv.read(ring_reg(5, ring_idx_regs[i]), data);
        ion_log::check(data == 0, $sformatf("ring 5 index register 0x%02h reads 0x%08h after rebase",
                                            ring_idx_regs[i], data));
      end
      drv.read(ring_reg(5, RingStatus), data);
      ion_log::check(!data[5], $sformatf("ring 5 rebase while disabled was refused: 0x%08h", data));
      prod[5] = 0;
      rung[5] = 0;
      sb.set_ring(5, ring_desc[5], ring_size[5], ring_cpl[5]);
      ring_used[5] = 1;
      drv.write(ring_reg(5, RingWeight), 32'h3);
      ring_weight[5] = 3;
      drv.write(ring_reg(5, RingCtrl), 32'h1);
      for (int n = 0; n < 3; n++) begin
        ion_job_stim js;
        ion_job_desc d;
        js = new_job_stim(tabs[n].rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
        d = place_job(js, tabs[n].table_id, tabs[n].dim);
        post(5, d);
      end
      ring_closed[5] = 0;

      repeat (3000) @(posedge sys.clk);
      stop_posting_wait();
      for (int r = 0; r < 8; r++) doorbell(r);
      $display("[%0d] ring 5 completed %0d jobs after its rebase", sys.cycle, sb.next_cpl[5]);
      wait_done();
      ion_log::check(sb.next_cpl[5] > 0, "ring 5 completed no job after its rebase");
      sb.final_checks(1);
    endtask

    // Compare a ring's indices, status and drain cause with the ring model
    task check_ring_model(int r, ion_ring_ref model, string what);
      logic [31:0] data;
      drv.read(ring_reg(r, RingProd), data);
      ion_log::check(data[15:0] == model.prod, $sformatf("%s: RING_PROD reads %0d, expected %0d",
                                                         what, data[15:0], model.prod));
      drv.read(ring_reg(r, RingCons), data);
      ion_log::check(data[15:0] == model.cons, $sformatf("%s: RING_CONS reads %0d, expected %0d",
                                                         what, data[15:0], model.cons));
      drv.read(ring_reg(r, RingCplIdx), data);
      ion_log::check(data[15:0] == model.cpl_idx, $sformatf(
                     "%s: RING_CPL_IDX reads %0d, expected %0d", what, data[15:0], model.cpl_idx));
      drv.read(ring_reg(r, RingStatus), data);
      ion_log::check(data[1:0] == model.status(), $sformatf(
                     "%s: RING_STATUS reads 0x%02h, expected drained %0d idle %0d", what, data,
                     model.status() >> 1, model.status() & 1));
      drv.read(RegIrqCause, data);
      ion_log::check(data[8+r] == model.drain_cause && reg_vif.irq == model.drain_cause, $sformatf(
                     "%s: drain cause %0d and irq_o %0d, expected %0d", what, data[8+r],
                     reg_vif.irq, model.drain_cause));
      $display("[%0d] %s: producer %0d, consumer %0d, completion %0d, drained %0d, drain cause %0d",
               sys.cycle, what, model.prod, model.cons, model.cpl_idx, model.drained,
               model.drain_cause);
    endtask

    // Wait until a ring's first jobs have their completion writes answered
    task wait_ring_answered(int r, int unsigned count, string what);
      longint unsigned start;
      start = sys.cycle;
      while (sb.cpl_b_count[r] < count && sys.cycle - start < 100000) @(posedge sys.clk);
      ion_log::check(sb.cpl_b_count[r] == count, $sformatf(
                     "%s: %0d of %0d completions answered", what, sb.cpl_b_count[r], count));
      repeat (20) @(posedge sys.clk);
    endtask

    // Post jobs of four 60-row bags on ring 0 without ringing its doorbell
    task post_drain_jobs(ion_version v, int count);
      repeat (count) begin
        ion_job_stim js;
        ion_job_desc d;
        js = fixed_job_stim(v.rows, rng.range(0, 2), rng.range(0, 1), 4, 60);
        d = place_job(js, v.table_id, v.dim);
        post(0, d, 0);
      end
    endtask

    // Doorbells written during and after a drain, and during an abort of an idle ring
    task test_drain_doorbell();
      ion_version v;
      ion_ring_ref model;
      logic [63:0] mask;
      logic [31:0] data;
      model = new();
      irq_enable = 32'h0000_0100;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 1);
      model.write_ctrl(4'h1);
      v = make_version(48, 64, 3000, 128);
      stage(v);
      mask = 0;
      mask[48] = 1;
      commit(mask);

      // Post three long jobs and let the ring fetch them
      $display("[%0d] posting three jobs on ring 0", sys.cycle);
      post_drain_jobs(v, 3);
      doorbell(0);
      model.doorbell(16'(prod[0]));
      drv.poll(ring_reg(0, RingCons), 32'hFFFF, prod[0], 100000, data);
      model.fetched_all();

      // Drain while the jobs run; the drained bit stays low
      $display("[%0d] draining ring 0", sys.cycle);
      drv.write(ring_reg(0, RingCtrl), 32'h5);
      model.write_ctrl(4'h5);
      drv.read(ring_reg(0, RingStatus), data);
      model.completed(16'(sb.cpl_b_count[0]));
      ion_log::check(sb.cpl_b_count[0] < 3, "the jobs completed before the drain was checked");
      ion_log::check(data[1] == model.drained, $sformatf(
                     "RING_STATUS reads 0x%02h while draining with jobs open", data));

      // Ring the doorbell during the drain
      post_drain_jobs(v, 2);
      doorbell(0);
      model.doorbell(16'(prod[0]));
      ion_log::check(sb.cpl_b_count[0] < 3, "the jobs completed before the doorbell in the drain");
      $display("[%0d] doorbell to %0d during the drain, %0d jobs answered", sys.cycle, prod[0],
               sb.cpl_b_count[0]);

      // The drain ends with the fetched jobs; the new ones stay posted
      wait_ring_answered(0, model.cons, "drain");
      model.completed(16'(sb.cpl_b_count[0]));
      drv.poll(ring_reg(0, RingStatus), 32'h2, 32'h2, 100000, data);
      check_ring_model(0, model, "drained after a doorbell in the drain");
      drv.write(RegIrqCause, 32'h100);
      model.clear_cause();
      check_ring_model(0, model, "drain cause cleared");

      // Ring the doorbell after the drain
      post_drain_jobs(v, 1);
      doorbell(0);
      model.doorbell(16'(prod[0]));
      repeat (3000) @(posedge sys.clk);
      check_ring_model(0, model, "doorbell after the drain");

      // Clear the drain; fetch resumes and no drain cause follows
      $display("[%0d] clearing the drain of ring 0", sys.cycle);
      drv.write(ring_reg(0, RingCtrl), 32'h1);
      model.write_ctrl(4'h1);
      drv.read(ring_reg(0, RingStatus), data);
      ion_log::check(data[1] == model.drained, $sformatf(
                     "RING_STATUS reads 0x%02h after the drain bit was cleared", data));
      drv.poll(ring_reg(0, RingCons), 32'hFFFF, prod[0], 100000, data);
      model.fetched_all();
      wait_ring_answered(0, model.cons, "jobs posted in and after the drain");
      model.completed(16'(sb.cpl_b_count[0]));
      check_ring_model(0, model, "jobs posted in and after the drain completed");

      // Abort the idle ring, then ring the doorbell
      $display("[%0d] aborting idle ring 0", sys.cycle);
      drv.write(ring_reg(0, RingCtrl), 32'h9);
      model.write_ctrl(4'h9);
      repeat (20) @(posedge sys.clk);
      check_ring_model(0, model, "abort of the idle ring");
      drv.write(RegIrqCause, 32'h100);
      model.clear_cause();
      post_drain_jobs(v, 1);
      doorbell(0);
      model.doorbell(16'(prod[0]));
      repeat (2000) @(posedge sys.clk);
      check_ring_model(0, model, "doorbell during the abort");

      // Clear the abort; the job is fetched and runs normally
      drv.write(ring_reg(0, RingCtrl), 32'h1);
      model.write_ctrl(4'h1);
      drv.poll(ring_reg(0, RingCons), 32'hFFFF, prod[0], 100000, data);
      model.fetched_all();
      wait_ring_answered(0, model.cons, "job posted during the abort");
      model.completed(16'(sb.cpl_b_count[0]));
      check_ring_model(0, model, "job posted during the abort completed");
      wait_done();
      sb.final_checks(1);
    endtask

    // Jobs on invalid and removed tables wait behind a long job on their ring
    task test_invalid_behind_long();
      ion_version v_long;
      ion_version v_gone;
      ion_version tabs[$];
      ion_job_rec long_rec;
      ion_job_rec invalid_rec;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      logic [31:0] data;
      int unsigned checked;
      int never_committed;
      never_committed = 41;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 4);
      setup_ring(1, 3, 1);
      v_long = make_version(12, 64, 3000, 128);
      v_gone = make_version(13, 64, 500, 128);
      stage(v_long);
      stage(v_gone);
      mask = 0;
      mask[12] = 1;
      mask[13] = 1;
      commit(mask);
      remove_table(13);
      start_service();

      // Post the long job, then failing jobs and a short one, and ring them at once
      js = fixed_job_stim(v_long.rows, 0, 0, 2, 1000);
      d = place_job(js, 12, 64);
      post(0, d, 0);
      long_rec = sb.by_ring[0][0];
      foreach (ring_fail_tables[i]) begin
        js = new_job_stim(100);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 3;}) ion_log::fail("randomize failed");
        d = place_job(js, ring_fail_tables[i], 64);
        post(0, d, 0);
      end
      js = new_job_stim(v_long.rows);
      js.srandom(rng.next());
      if (!js.randomize() with {num_bags <= 3;}) ion_log::fail("randomize failed");
      d = place_job(js, 12, 64);
      d.mode = 3;
      post(0, d, 0);

      // Post an invalid descriptor on a table that was never committed
      ion_log::check(!sb.versions.exists(never_committed), $sformatf(
                     "table %0d was committed before its job", never_committed));
      js = new_job_stim(100);
      js.srandom(rng.next());
      if (!js.randomize() with {num_bags <= 3;}) ion_log::fail("randomize failed");
      d = place_job(js, never_committed, 64);
      d.mode = 3;
      post(0, d, 0);
      invalid_rec = sb.by_ring[0][prod[0] - 1];
      js = new_job_stim(v_long.rows);
      js.srandom(rng.next());
      if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
      d = place_job(js, 12, 64);
      post(0, d, 1);

      // Run traffic on ring 1 meanwhile
      tabs.push_back(v_long);
      for (int n = 0; n < 6; n++) begin
        js = new_job_stim(v_long.rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
        d = place_job(js, 12, 64);
        post(1, d);
      end

      // Check that the completion index stays at 0 until the long job completes
      checked = 0;
      while (!long_rec.done) begin
        drv.read(ring_reg(0, RingCplIdx), data);
        if (!long_rec.done) begin
          ion_log::check(data[15:0] == 0, $sformatf(
                         "ring 0 completion index %0d while the long job at index 0 runs", data[15:0]));
          checked++;
        end
        repeat (300) @(posedge sys.clk);
      end
      $display("[%0d] long job done, completion index read %0d times while it ran", sys.cycle,
               checked);
      ion_log::check(checked > 5, "the long job ended before its failing followers were checked");
      wait_done();
      sb.final_checks(1);
      ion_log::check(sb.event_seen.exists(13) && sb.event_seen[13].exists(v_gone.gen),
                     "removed table 13 raised no retire event");

      // Check that the invalid descriptor hid the missing table
      ion_log::check(invalid_rec.done && invalid_rec.record[0] == 32'(1 << StInvalidDesc),
                     $sformatf("invalid descriptor on table %0d completed with status 0x%03h, expected invalid_desc only",
                               never_committed, invalid_rec.record[0]));
    endtask

    // Abort a ring whose admitted jobs hold a version, then commit that table
    task test_abort_commit();
      ion_version v_hold;
      ion_version v_new;
      ion_version v_other;
      ion_version tabs[$];
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      logic [31:0] data;
      longint unsigned start;
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 2);
      setup_ring(1, 3, 4);
      setup_ring(2, 3, 1);
      v_hold = make_version(14, 64, 4000, 128);
      v_other = make_version(15, 128, 2000, 256);
      stage(v_hold);
      stage(v_other);
      mask = 0;
      mask[14] = 1;
      mask[15] = 1;
      commit(mask);
      start_service();

      // Post long jobs on ring 1 that hold table 14, and short jobs on the other rings
      for (int n = 0; n < 8; n++) begin
        js = new_job_stim(v_hold.rows);
        js.srandom(rng.next());
        js.empty_bag_pct = 0;
        js.big_bag_pct = 0;
        js.min_bag = 150;
        js.max_bag = 300;
        if (!js.randomize() with {num_bags inside {[2 : 3]};}) ion_log::fail("randomize failed");
        d = place_job(js, 14, 64);
        post(1, d, n == 7);
      end
      tabs.push_back(v_other);
      job_bags_max = 2;
      job_bag_rows_max = 40;
      job_big_pct = 0;
      ring_closed[1] = 1;
      start_posting(24, tabs, 0);

      // Abort once rows of table 14 are being read
      start = sys.cycle;
      while (!region_read(v_hold)) begin
        @(posedge sys.clk);
        if (sys.cycle - start > 100000) $fatal(1, "table 14 was never read");
      end
      repeat (1500) @(posedge sys.clk);
      foreach (sb.jobs[k]) if (sb.jobs[k].ring == 1 && !sb.jobs[k].done) sb.jobs[k].abort_ok = 1;
      $display("[%0d] aborting ring 1 with %0d row reads outstanding", sys.cycle,
               axi.row_reads_out);
      drv.write(ring_reg(1, RingCtrl), 32'h9);

      // Commit table 14 at once, while aborted jobs still hold generation 1
      v_new = make_version(14, 64, 4000, 128);
      stage(v_new);
      mask = 0;
      mask[14] = 1;
      commit(mask);
      $display("[%0d] table 14 committed to gen %0d, %0d row reads outstanding", sys.cycle,
               v_new.gen, axi.row_reads_out);
      drv.poll(ring_reg(1, RingStatus), 32'h1, 32'h1, 100000, data);
      drv.write(ring_reg(1, RingCtrl), 32'h1);
      ring_closed[1] = 0;

      // Post new jobs on ring 1, which read the new version
      for (int n = 0; n < 3; n++) begin
        js = new_job_stim(v_new.rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
        d = place_job(js, 14, 64);
        post(1, d);
      end
      while (!posting_done) @(posedge sys.clk);
      wait_done();
      sb.final_checks(1);
      ion_log::check(sb.event_seen.exists(14) && sb.event_seen[14].exists(v_hold.gen), $sformatf(
                     "no retire event of table 14 gen %0d after the abort", v_hold.gen));
    endtask

    function bit region_read(ion_version v);
      foreach (sb.reads_seen[a]) if (a >= v.base && a < v.base + v.rows * v.stride) return 1;
      return 0;
    endfunction

    // A descriptor read error halts one ring while the others run
    task test_desc_err();
      ion_version tabs[$];
      ion_job_stim js;
      ion_job_desc d;
      logic [31:0] data;
      logic [31:0] cons_a;
      logic [31:0] cons_b;
      expect_halts = 1;
      hold_halted[3] = 1;
      ring_ops_bring_up(tabs);
      ring_closed[3] = 1;
      errs.add(KindDesc, ring_desc[3] + 2 * 64, ring_desc[3] + 3 * 64, RespSlvErr);
      start_service();
      start_posting(100000, tabs, 0);
      for (int n = 0; n < 5; n++) begin
        js = new_job_stim(tabs[0].rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
        d = place_job(js, tabs[0].table_id, tabs[0].dim);
        post(3, d, n == 4);
      end

      // Check that the ring halts with the descriptor error and fetches nothing more
      drv.poll(ring_reg(3, RingStatus), 32'h4, 32'h4, 100000, data);
      ion_log::check(data[3] && !data[4], $sformatf(
                     "ring 3 halted with status 0x%08h, expected the descriptor error bit", data));
      repeat (500) @(posedge sys.clk);
      errs.remove(KindDesc, ring_desc[3] + 2 * 64);
      for (int n = 0; n < 2; n++) begin
        js = new_job_stim(tabs[1].rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 2;}) ion_log::fail("randomize failed");
        d = place_job(js, tabs[1].table_id, tabs[1].dim);
        post(3, d);
      end
      drv.read(ring_reg(3, RingCons), cons_a);
      run_window(3, 4000, "halt of ring 3");
      drv.read(ring_reg(3, RingCons), cons_b);
      $display("[%0d] ring 3 halted: consumer %0d then %0d, producer %0d", sys.cycle,
               cons_a[15:0], cons_b[15:0], prod[3]);
      ion_log::check(cons_b[15:0] == cons_a[15:0], "halted ring 3 fetched descriptors");
      ion_log::check(cons_a[15:0] >= 3 && cons_a[15:0] < 7, $sformatf(
                     "halted ring 3 consumer index %0d", cons_a[15:0]));

      // Clear the halt and let the ring finish
      drv.write(ring_reg(3, RingStatus), 32'hC);
      drv.read(ring_reg(3, RingStatus), data);
      ion_log::check(data[3:2] == 0, $sformatf("ring 3 status 0x%08h after clearing the halt", data));
      hold_halted[3] = 0;
      repeat (3000) @(posedge sys.clk);
      stop_posting_wait();
      for (int r = 0; r < 8; r++) doorbell(r);
      wait_done();
      sb.final_checks(1);
      ion_log::check(sb.by_ring[3][2].record[0] == 32'h20 && sb.by_ring[3][2].record[2] == 0,
                     $sformatf("ring 3 index 2 record: status 0x%08h cookie 0x%08h",
                               sb.by_ring[3][2].record[0], sb.by_ring[3][2].record[2]));
    endtask

    // Completion-write errors halt a ring; weight and offsets read errors fail jobs
    task test_write_errs();
      ion_version v;
      ion_version tabs[$];
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      logic [31:0] data;
      expect_halts = 1;
      irq_enable = 32'h03FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      for (int r = 0; r < 4; r++) setup_ring(r, 3, 2);
      v = make_version(16, 128, 3000, 256);
      stage(v);
      mask = 0;
      mask[16] = 1;
      commit(mask);
      start_service();

      // Answer the completion writes of ring 2 index 1 with SLVERR and index 4 with DECERR
      errs.add(KindWrite, ring_cpl[2] + 32, ring_cpl[2] + 64, RespSlvErr);
      errs.add(KindWrite, ring_cpl[2] + 4 * 32, ring_cpl[2] + 5 * 32, RespDecErr);
      for (int n = 0; n < 6; n++) begin
        js = new_job_stim(v.rows);
        js.srandom(rng.next());
        if (!js.randomize() with {num_bags <= 3;}) ion_log::fail("randomize failed");
        d = place_job(js, 16, 128);
        post(2, d);
      end

      // Post weighted jobs with a weight read error, and jobs with an offsets read error
      for (int n = 0; n < 6; n++) begin
        addr_t a;
        js = new_job_stim(v.rows);
        js.srandom(rng.next());
        js.empty_bag_pct = 0;
        if (!js.randomize() with {num_bags inside {[2 : 5]};}) ion_log::fail("randomize failed");
        js.mode = (n < 4) ? 1 : 0;
        d = place_job(js, 16, 128);
        if (n < 4) begin
          a = d.weight_addr + 2 * rng.range(0, js.num_indices - 1);
        end else begin
          a = d.offsets_addr + 4 * rng.range(1, js.num_bags);
        end
        errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32, n % 2 ? RespDecErr : RespSlvErr);
        post(n % 2, d);
      end

      // Add a job with an output write error
      js = new_job_stim(v.rows);
      js.srandom(rng.next());
      if (!js.randomize() with {num_bags inside {[2 : 4]};}) ion_log::fail("randomize failed");
      d = place_job(js, 16, 128);
      errs.add(KindWrite, d.out_addr + d.out_stride, d.out_addr + d.out_stride + 32, RespSlvErr);
      post(3, d);
      wait_done();
      sb.final_checks(1);
      ion_log::check(halt_status[2][4] && !halt_status[2][3], $sformatf(
                     "ring 2 halt status 0x%08h, expected the completion write error bit",
                     halt_status[2]));
      for (int r = 0; r < 4; r++) begin
        if (r != 2) ion_log::check(halt_status[r] == 0, $sformatf("ring %0d halted, status 0x%08h",
                                                                   r, halt_status[r]));
      end
    endtask

    // The register port and memory port right after reset, idle and under traffic
    task test_reset_ready();
      ion_version tabs[$];
      check_reset_values();
      reset_dut(4, 1);
      bring_up(4, 3, tabs);
      start_service();
      start_posting(10, tabs, 0);
      repeat (4000) @(posedge sys.clk);
      stop_posting_wait();
      stop_service();
      reset_dut(2, 1);
      check_reset_values();
      test_smoke_after_reset();
    endtask

    `include "ion_test_traffic.svh"
    `include "ion_test_q8.svh"
    `include "ion_test_rebase.svh"
    `include "ion_test_reset.svh"

    // Run the test named on the command line
    // Stimulus of a job whose bags read listed rows, bags separated by -1, all with one weight
    function ion_job_stim listed_job_stim(int unsigned table_rows, int unsigned mode,
                                          int unsigned fmt, int rows[$], logic [15:0] weight);
      ion_job_stim js;
      int unsigned bags;
      int unsigned n;
      bags = 1;
      foreach (rows[i]) if (rows[i] < 0) bags++;
      js = fixed_job_stim(table_rows, mode, fmt, bags, 1);
      js.num_indices = rows.size() - (bags - 1);
      js.indices = new[js.num_indices];
      js.weights = new[js.num_indices];
      js.bag_rows[0] = 0;
      n = 0;
      bags = 0;
      foreach (rows[i]) begin
        if (rows[i] < 0) begin
          js.offsets[bags+1] = js.offsets[bags] + js.bag_rows[bags];
          bags++;
          js.bag_rows[bags] = 0;
        end else begin
          js.indices[n] = rows[i];
          js.weights[n] = weight;
          js.bag_rows[bags]++;
          n++;
        end
      end
      js.offsets[bags+1] = js.offsets[bags] + js.bag_rows[bags];
      return js;
    endfunction

    // Non-finite and overflowing inputs in every mode and format, and bfloat16 rounding ties
    task test_nonfinite();
      ion_version v;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      logic [15:0] special[13];
      int bags[$];
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 3, 1);
      setup_ring(1, 3, 1);

      // Rows 0 to 12 hold one value in every element: a NaN, +inf, -inf, the largest finite
      // values of both signs, 1.0, 2^-8, 1 + 2^-7, the smallest subnormal, +0, -0, -1.0 and -2.0
      special = '{16'h7FC1, 16'h7F80, 16'hFF80, 16'h7F7F, 16'hFF7F, 16'h3F80, 16'h3B80, 16'h3F81,
                  16'h0001, 16'h0000, 16'h8000, 16'hBF80, 16'hC000};
      v = make_version(9, 64, 64, 128);
      foreach (special[r]) begin
        for (int k = 0; k < 4; k++) mem.write_beat(v.base + r * 128 + k * 32, {16{special[r]}});
      end
      stage(v);
      mask = 0;
      mask[9] = 1;
      commit(mask);
      sb.dump_version(v);
      start_service();

      // A NaN; a lone infinity; both infinities; two maxima in one partial; two maxima in the
      // two leaves of a node, of each sign; 1 + 2^-8 and 1 + 2^-7 + 2^-8, which are bfloat16
      // ties; subnormals; zeros of both signs, and signed values, in the two leaves of a node
      bags = '{0, 20, 21, -1, 1, 20, 1, 21, -1, 1, 2, 20, -1, 3, 20, 21, 22, 23, 24, 25, 26, 3, -1,
               3, 3, -1, 4, 4, -1, 5, 6, -1, 7, 6, -1, 8, 8, 20, -1, 9, 10, -1, 10, 10, -1, 11, 5,
               -1, 11, 12, -1, 12, 11};
      for (int mode = 0; mode < 3; mode++) begin
        for (int fmt = 0; fmt < 2; fmt++) begin
          js = listed_job_stim(v.rows, mode, fmt, bags, 16'h3F80);
          d = place_job(js, 9, 64);
          post(mode % 2, d);
        end
      end

      // Products that overflow from finite inputs
      bags = '{3, 20, -1, 4, 21, 22};
      js = listed_job_stim(v.rows, 1, 0, bags, 16'h4000);
      d = place_job(js, 9, 64);
      post(0, d);
      wait_done();
      sb.final_checks(1);
    endtask

    // Every bag size class on tables of 64, 128, 192 and 256 dimensions, in every mode
    task test_shapes();
      ion_version tabs[$];
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      int unsigned sizes[7] = '{0, 1, 5, 8, 9, 40, 300};
      irq_enable = 32'h01FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      setup_ring(0, 4, 2);
      setup_ring(5, 4, 1);
      mask = 0;
      for (int i = 0; i < 4; i++) begin
        ion_version v;
        v = make_version(30 + i, 64 * (i + 1), 700, 128 * (i + 1) + 32 * (i % 2));
        stage(v);
        mask[30+i] = 1;
        tabs.push_back(v);
      end
      commit(mask);
      start_service();
      foreach (tabs[i]) begin
        for (int mode = 0; mode < 3; mode++) begin
          js = fixed_job_stim(tabs[i].rows, mode, (mode + i) % 2, 7, 0);
          foreach (sizes[b]) js.bag_rows[b] = sizes[b];

          // Keep one bag at the largest size on the smallest table
          if (i == 0 && mode == 1) js.bag_rows[6] = MaxBag;
          foreach (sizes[b]) js.offsets[b+1] = js.offsets[b] + js.bag_rows[b];
          js.num_indices = js.offsets[7] - js.offsets[0];
          js.indices = new[js.num_indices];
          js.weights = new[js.num_indices];
          foreach (js.indices[n]) begin
            js.indices[n] = rng.range(0, tabs[i].rows - 1);
            js.weights[n] = {rng.range(0, 1) == 1, 8'(rng.range(118, 132)), 7'(rng.next())};
          end
          d = place_job(js, tabs[i].table_id, tabs[i].dim);

          // Move one job's offsets and index arrays to end 8 bytes past a page
          if (i == 1 && mode == 0) begin
            addr_t a;
            a = alloc(2 * 4096 + 4 * js.num_indices, 4096) + 4096 - 4 * (js.num_bags + 1) + 8;
            foreach (js.offsets[n]) mem.write32(a + 4 * n, js.offsets[n]);
            d.offsets_addr = a;
            a = alloc(2 * 4096 + 4 * js.num_indices, 4096) + 4096 - 4 * js.num_indices + 8;
            foreach (js.indices[n]) mem.write32(a + 4 * n, js.indices[n]);
            d.index_addr = a;
          end
          post((mode == 1) ? 5 : 0, d);
        end
      end
      wait_done();
      sb.final_checks(1);
    endtask

    // SLVERR and DECERR on every kind of read and write
    task test_error_kinds();
      ion_version v;
      ion_job_stim js;
      ion_job_desc d;
      logic [63:0] mask;
      expect_halts = 1;
      irq_enable = 32'h03FF_FFFF;
      drv.write(RegIrqEnable, irq_enable);
      for (int r = 0; r < 2; r++) setup_ring(r, 4, 1);
      v = make_version(17, 64, 200, 128);
      stage(v);
      mask = 0;
      mask[17] = 1;
      commit(mask);
      start_service();

      // Place every error before any job is posted, because the model reads the error map at
      // posting; rows 100 and up are read only by the jobs given row errors
      for (int k = 0; k < 2; k++) begin
        logic [1:0] code;
        code = k ? RespDecErr : RespSlvErr;
        errs.add(KindDesc, ring_desc[k] + 64, ring_desc[k] + 128, code);
        errs.add(KindWrite, ring_cpl[k] + 6 * 32, ring_cpl[k] + 7 * 32, code);
        errs.add(KindRow, v.base + (100 + k) * 128 + 32, v.base + (100 + k) * 128 + 64, code);
      end
      for (int k = 0; k < 2; k++) begin
        logic [1:0] code;
        code = k ? RespDecErr : RespSlvErr;
        for (int n = 0; n < 8; n++) begin
          addr_t a;
          js = fixed_job_stim(v.rows, (n == 4) ? 1 : 0, n % 2, 3, 5);
          foreach (js.indices[i]) js.indices[i] = rng.range(0, 99);
          if (n == 5) js.indices[7] = 100 + k;
          d = place_job(js, v.table_id, v.dim);
          case (n)
            2: a = d.offsets_addr + 4 * 2;
            3: a = d.index_addr + 4 * 6;
            4: a = d.weight_addr + 2 * 6;
            default: a = '0;
          endcase
          if (a != 0) errs.add(KindMeta, {a[47:5], 5'b0}, {a[47:5], 5'b0} + 32, code);
          if (n == 7) begin
            errs.add(KindWrite, d.out_addr + d.out_stride, d.out_addr + d.out_stride + 32, code);
          end
          post(k, d);
        end
      end
      wait_done();
      sb.final_checks(1);
      for (int k = 0; k < 2; k++) begin
        ion_log::check(halt_status[k][3] && halt_status[k][4], $sformatf(
                       "ring %0d halt status 0x%08h, expected both read and write error bits", k,
                       halt_status[k]));
      end
    endtask

    // Refused register writes, a commit that waits for event queue room, and empty pops
    task test_reg_events();
      ion_version v;
      logic [63:0] mask;
      logic [31:0] data;
      logic [31:0] head;
      logic [1:0] resp;
      logic [31:0] old_value;
      logic [5:0] rebase_regs[5] = '{RingDescLo, RingDescHi, RingSize, RingCplLo, RingCplHi};
      int unsigned waited;
      expect_error_causes = 1;

      // Rebase and resize writes to an enabled ring are refused and leave the registers alone
      setup_ring(0, 2, 1);
      foreach (rebase_regs[i]) begin
        drv.read(ring_reg(0, rebase_regs[i]), old_value);
        drv.write(ring_reg(0, rebase_regs[i]), old_value ^ 32'h0000_0101);
        drv.read(ring_reg(0, rebase_regs[i]), data);
        ion_log::check(data == old_value, $sformatf(
                       "ring register 0x%02h reads 0x%08h after a refused write, was 0x%08h",
                       rebase_regs[i], data, old_value));
      end
      drv.read(ring_reg(0, RingStatus), data);
      ion_log::check(data[5], $sformatf("RING_STATUS reads 0x%08h after refused writes", data));
      drv.write(ring_reg(0, RingStatus), 32'h20);
      drv.read(RegError, data);
      ion_log::check(data == 32'h8, $sformatf("ERROR reads 0x%08h after refused ring writes", data));
      drv.write(RegError, data);

      // An address that holds no register
      drv.read_resp(16'h0018, data, resp);
      ion_log::check(resp == RespSlvErr && data == 0, $sformatf(
                     "read of 0x0018 answered %0d with 0x%08h", resp, data));
      drv.write_resp(16'h0018, 32'hFFFF_FFFF, 4'hF, resp);
      ion_log::check(resp == RespSlvErr, $sformatf("write of 0x0018 answered %0d", resp));

      // A malformed staging write
      drv.write(RegStageBaseLo, 32'h1000);
      drv.write(RegStageBaseHi, 32'h0);
      drv.write(RegStageRows, 16);
      drv.write(RegStageStride, 256);
      drv.write(RegStageDim, 32'h0001_0048);
      drv.write(RegStageTable, 12);
      drv.write(RegStageWrite, 1);
      drv.read(RegError, data);
      ion_log::check(data == 32'h2, $sformatf(
                     "ERROR reads 0x%08h after a malformed staging write", data));
      drv.write(RegError, data);
      drv.write(RegTableSelect, 12);
      drv.read(RegTableState, data);
      ion_log::check(data == 0, $sformatf("TABLE_STATE of table 12 reads 0x%08h", data));

      // Fill the event queue with the retire events of 64 commits of one table
      mask = 0;
      mask[12] = 1;
      for (int n = 0; n < 65; n++) begin
        v = make_version(12, 64, 16, 128);
        stage(v);
        commit(mask);
      end
      drv.read(RegEventCount, data);
      ion_log::check(data == 64, $sformatf("EVENT_COUNT reads %0d after 64 retiring commits",
                                           data));

      // One more commit waits for room; staging writes and commits to it are refused meanwhile
      v = make_version(12, 64, 16, 128);
      stage(v);
      fork
        commit(mask);
      join_none
      repeat (100) @(posedge sys.clk);
      drv.read(RegEventCount, data);
      ion_log::check(data == 64, $sformatf("EVENT_COUNT reads %0d with the queue full", data));
      drv.read(RegCommitStatus, data);
      ion_log::check(data == 1, $sformatf("COMMIT_STATUS reads 0x%08h with the queue full", data));
      drv.write(RegStageWrite, 1);
      drv.write(RegCommit, 1);
      drv.read(RegError, data);
      ion_log::check(data == 32'h5, $sformatf("ERROR reads 0x%08h after refused writes", data));
      drv.write(RegError, data);
      drv.write(RegTableSelect, 12);
      drv.read(RegTableState, data);
      ion_log::check(data[15:0] == 16'(v.gen - 1) && data[16] && data[17], $sformatf(
                     "TABLE_STATE of table 12 reads 0x%08h while gen %0d waits", data, v.gen));

      // Free one entry and let the commit apply
      drv.read(RegEventHead, head);
      if (head[31]) sb.note_event(head[29:24], head[15:0]);
      drv.write(RegEventPop, 1);
      waited = 0;
      while (commit_pending && waited < 20000) begin
        @(posedge sys.clk);
        waited++;
      end
      ion_log::check(!commit_pending, "the waiting commit never applied");
      drain_events();

      // Pop an empty queue
      drv.read(RegEventHead, head);
      ion_log::check(!head[31], $sformatf("EVENT_HEAD reads 0x%08h with the queue empty", head));
      drv.write(RegEventPop, 1);
      drv.read(RegEventCount, data);
      ion_log::check(data == 0, $sformatf("EVENT_COUNT reads %0d after a pop of an empty queue",
                                          data));
      drv.read(RegStatus, data);
      ion_log::check(data == 32'h4, $sformatf("STATUS reads 0x%08h at the end", data));
      sb.final_checks(1);
    endtask

    task run();
      $display("test %s, seed %0d, build %s%s", test_name, seed, build_q ? "Q" : "S",
               q8_pct != 0 ? $sformatf(", %0d%% of tables Q8", q8_pct) : "");
      if (q8_pct != 0 && !build_q) ion_log::fail("Q8 tables need build Q");

      // The event head test reads EVENT_HEAD in the first cycle after the first reset
      reset_dut(5, test_name == "event_head", RegEventHead, 32'h0);
      open_dump();
      case (test_name)
        "smoke": test_smoke();
        "random": test_random(16 * job_count_scale, 1);
        "random_clean": test_random(12 * job_count_scale, 0);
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
        "ring_ops": test_ring_ops();
        "invalid_behind_long": test_invalid_behind_long();
        "abort_commit": test_abort_commit();
        "desc_err": test_desc_err();
        "write_errs": test_write_errs();
        "reset_ready": test_reset_ready();
        "traffic": test_traffic();
        "traffic_util": test_traffic_util();
        "long_bag_meta_err": test_long_bag_meta_err();
        "long_bag_follow": test_long_bag_follow();
        "long_bag_meta_cases": test_long_bag_meta_cases();
        "nonfinite": test_nonfinite();
        "shapes": test_shapes();
        "error_kinds": test_error_kinds();
        "reg_events": test_reg_events();
        "meta_err_unused": test_meta_err_unused();
        "drain_doorbell": test_drain_doorbell();
        "format_regs": test_format_regs();
        "q8_dims": test_q8_dims();
        "q8_mixed": test_q8_mixed();
        "q8_format_commit": test_q8_format_commit();
        "q8_split": test_q8_split();
        "q8_errors": test_q8_errors();
        "q8_abort": test_q8_abort();
        "q8_directed": test_q8_directed();
        "q8_cancel": test_q8_cancel();
        "q8_rate": test_q8_rate();
        "bq3": test_bq3();
        "rebase_cpl": test_rebase_cpl();
        "event_head": test_event_head();
        "short_reset": test_short_reset();
        default: ion_log::fail({"unknown test ", test_name});
      endcase
      if (sb.dump_fd != 0) $fclose(sb.dump_fd);
      jobs_total += sb.jobs_done;
      $display("test %s: %0d checks, %0d jobs, %0d bags and %0d elements checked, max %0d row reads and %0d row beats outstanding",
               test_name, ion_log::checks, jobs_total, bags_total + sb.bags_checked,
               elements_total + sb.elements_checked, axi.max_row_reads_out, axi.max_row_beats_out);
      ion_log::check(ion_log::checks > 0, "the test made no checks");
      $display("%0d passed, %0d failed", ion_log::checks, ion_log::errors);
    endtask
  endclass

endpackage
