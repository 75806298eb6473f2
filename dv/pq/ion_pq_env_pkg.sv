// PQ retrieval engine stimulus, environment and tests

package ion_pq_env_pkg;

  import ion_pq_pkg::*;
  import ion_ref_pkg::*;
  import ion_tb_pkg::*;
  import ion_pq_ref_pkg::*;
  import ion_pq_tb_pkg::*;

  // Shape, segments, content and planned error of one job
  class ion_pq_job_cfg;
    string name = "job";
    int unsigned dim = 64;
    int unsigned subs = 8;
    bit l2 = 0;
    int unsigned k = 10;
    int unsigned counts[$];
    int id_rule[$];
    ion_pq_err_e err = ErrNone;
    int unsigned err_where = 0;
    logic [1:0] err_code = 2'b10;
    int unsigned exp_lo = 118;
    int unsigned exp_hi = 136;
    int unsigned code_mode = 0;
    int unsigned value_mode = 0;
    bit cross_pages = 0;
    int unsigned bad_field = 0;
    ion_pq_job_rec share;

    function new(string name = "job", int unsigned dim = 64, int unsigned subs = 8, bit l2 = 0,
                 int unsigned k = 10);
      this.name = name;
      this.dim = dim;
      this.subs = subs;
      this.l2 = l2;
      this.k = k;
    endfunction
  endclass

  // Code modes
  localparam int unsigned CodesRandom = 0;
  localparam int unsigned CodesHigh = 1;
  localparam int unsigned CodesImproving = 2;
  localparam int unsigned CodesSpecial = 3;

  // Value modes of the query and codebook
  localparam int unsigned ValuesGenerated = 0;
  localparam int unsigned ValuesImproving = 1;
  localparam int unsigned ValuesSpecial = 2;

  // Rows of the special codebook
  localparam int unsigned SpecialRows = 8;

  // Registers that read zero after reset
  localparam logic [11:0] ResetZeroRegs[17] = '{
      RegRingBaseLo, RegRingBaseHi, RegRingSize, RegCplBaseLo, RegCplBaseHi, RegProd, RegCons,
      RegCplIdx, RegJobs, RegItemsLo, RegItemsHi, RegInsertedLo, RegInsertedHi, RegBusyLo,
      RegBusyHi, RegIrqEnable, RegError};

  // Shapes
  localparam int unsigned Dims[3] = '{64, 128, 256};
  localparam int unsigned Subs[3] = '{8, 16, 32};

  // Cases of the tests
  localparam logic [31:0] BadSizes[5] = '{32'd0, 32'd3, 32'd48, 32'h2_0000, 32'hFFFF_FFFF};
  localparam int unsigned WrapSizes[3] = '{4, 1, 8};
  localparam int unsigned PartialCounts[8] = '{13, 7, 1, 3, 33, 5, 63, 2};
  localparam ion_pq_err_e BehindLong[2] = '{ErrNone, ErrDesc};
  localparam string AbortPhases[7] = '{"segment table", "query", "codebook", "codes", "drain",
                                       "writes", "paused"};
  localparam string ResetPoints[4] = '{"segment table", "codebook", "codes", "writes"};

  class ion_pq_env;
    virtual ion_sys_if sys;
    virtual ion_mem_if mem_vif;
    virtual ion_reg_if reg_vif;
    ion_mem mem;
    ion_err_map errs;
    ion_pq_axi_mem axi;
    ion_lite_drv drv;
    ion_pq_scoreboard sb;
    ion_pq_model model;
    ion_rng rng;

    string test_name;
    int unsigned seed;
    string out_dir;
    addr_t next_free;
    int unsigned job_serial;

    // Ring
    addr_t ring_base;
    int unsigned ring_size;
    addr_t cpl_base;
    int unsigned prod;
    int unsigned rung;
    int unsigned cpl_idx_seen;
    bit halt_expected;
    logic [31:0] irq_enable;

    // Totals over resets
    int unsigned jobs_total;
    int unsigned results_total;
    int unsigned aborted_total;

    function new(virtual ion_sys_if sys, virtual ion_mem_if mem_vif, virtual ion_reg_if reg_vif);
      this.sys = sys;
      this.mem_vif = mem_vif;
      this.reg_vif = reg_vif;
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("out=%s", out_dir)) out_dir = "";
      rng = new(seed);
      mem = new();
      errs = new();
      axi = new(mem_vif, sys, mem, errs, seed * 7 + 3);
      drv = new(reg_vif, sys, seed * 11 + 5);
      sb = new(sys, mem, errs);
      axi.pq_sb = sb;
      model = new();
      next_free = 48'h0B00_0000_0000 + 48'(rng.range(0, 255)) * 48'h1_0000_0000;
      irq_enable = 32'h7;
    endfunction

    // Memory layout
    function addr_t alloc(longint unsigned bytes, int unsigned align = 4096);
      addr_t a;
      a = (next_free + align - 1) / align * align;
      next_free = a + bytes + 48'(rng.range(1, 3)) * 4096;
      return a;
    endfunction

    // Place an array so that it crosses a 4 KB page, before_page bytes ahead of it
    function addr_t alloc_across(longint unsigned bytes, int unsigned before_page);
      addr_t a;
      a = alloc(bytes + 4096, 4096);
      return a + 4096 - before_page;
    endfunction

    function void write64(addr_t a, logic [63:0] value);
      mem.write32(a, value[31:0]);
      mem.write32(a + 4, value[63:32]);
    endfunction

    // Junk for the bits that the engine ignores
    function logic [63:0] with_junk(addr_t a);
      return {16'(rng.next()), a};
    endfunction

    static function logic [15:0] bf16_of(int value);
      shortreal f;
      f = shortreal'(value);
      return 16'($shortrealtobits(f) >> 16);
    endfunction

    // Register access helpers
    task reg_write(logic [11:0] addr, logic [31:0] data);
      drv.write({4'h0, addr}, data);
    endtask

    task reg_read(logic [11:0] addr, output logic [31:0] data);
      drv.read({4'h0, addr}, data);
    endtask

    task expect_reg(logic [11:0] addr, logic [31:0] want, string what);
      logic [31:0] data;
      reg_read(addr, data);
      ion_log::check(data == want, $sformatf("%s reads 0x%08h, expected 0x%08h", what, data, want));
    endtask

    // Reset the engine and the memory together
    task reset_dut(int unsigned cycles, bit first_cycle_read);
      @(posedge sys.clk);
      #2;
      sys.rst_n = 0;
      reg_vif.req <= '0;
      repeat (cycles) @(posedge sys.clk);
      jobs_total += sb.jobs_done;
      results_total += sb.results_checked;
      aborted_total += sb.jobs_aborted;
      sb.jobs_done = 0;
      sb.results_checked = 0;
      sb.jobs_aborted = 0;
      sb.reset_state();
      axi.pq_reset();
      errs.clear();
      drv.read_lock = new(1);
      drv.write_lock = new(1);
      prod = 0;
      rung = 0;
      cpl_idx_seen = 0;
      ring_size = 0;
      halt_expected = 0;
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
      reg_vif.req.ar.addr <= {4'h0, RegId};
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

    // Reset values that the specification gives
    task check_reset_values();
      $display("[%0d] checking the reset values of the registers", sys.cycle);
      expect_reg(RegId, IdValue, "ID");
      expect_reg(RegCaps, 32'h003F_8100, "CAPS");
      expect_reg(RegStatus, 32'h0, "STATUS after reset");
      expect_reg(RegCtrl, 32'h0, "CTRL after reset");
      expect_reg(RegIrqCause, 32'h0, "IRQ_CAUSE after reset");
      foreach (ResetZeroRegs[i]) expect_reg(ResetZeroRegs[i], 32'h0, reg_name(ResetZeroRegs[i]));
      ion_log::check(reg_vif.irq == 0, "irq_o high after reset");
    endtask

    static function string reg_name(logic [11:0] addr);
      case (addr)
        RegRingBaseLo: return "RING_BASE_LO";
        RegRingBaseHi: return "RING_BASE_HI";
        RegRingSize: return "RING_SIZE";
        RegCplBaseLo: return "CPL_BASE_LO";
        RegCplBaseHi: return "CPL_BASE_HI";
        RegProd: return "PROD";
        RegCons: return "CONS";
        RegCplIdx: return "CPL_IDX";
        RegJobs: return "JOBS";
        RegItemsLo: return "ITEMS_LO";
        RegItemsHi: return "ITEMS_HI";
        RegInsertedLo: return "INSERTED_LO";
        RegInsertedHi: return "INSERTED_HI";
        RegBusyLo: return "BUSY_LO";
        RegBusyHi: return "BUSY_HI";
        default: return $sformatf("register 0x%03h", addr);
      endcase
    endfunction

    // Set the ring up while it is disabled and idle, then enable it
    task setup_ring(int unsigned size, int unsigned base_before_page = 0);
      logic [31:0] data;
      addr_t base;
      addr_t cpl;
      reg_write(RegCtrl, 32'h0);
      if (base_before_page != 0) base = alloc_across(size * PqDescBytes, base_before_page);
      else base = alloc(size * PqDescBytes, 64 * rng.range(1, 64));
      cpl = alloc(size * PqCplBytes, 32 * rng.range(1, 128));
      reg_write(RegRingBaseLo, base[31:0] | 32'(rng.range(0, 63)));
      reg_write(RegRingBaseHi, {16'h0, base[47:32]});
      reg_write(RegRingSize, size);
      reg_write(RegCplBaseLo, cpl[31:0] | 32'(rng.range(0, 31)));
      reg_write(RegCplBaseHi, {16'h0, cpl[47:32]});
      expect_reg(RegRingBaseLo, base[31:0], "RING_BASE_LO, low bits read as zero");
      expect_reg(RegCplBaseLo, cpl[31:0], "CPL_BASE_LO, low bits read as zero");
      expect_reg(RegRingSize, size, "RING_SIZE");
      reg_read(RegStatus, data);
      ion_log::check(data[6] == 0, $sformatf("STATUS 0x%08h shows a refused ring write", data));
      ring_base = base;
      ring_size = size;
      cpl_base = cpl;
      prod = 0;
      rung = 0;
      cpl_idx_seen = 0;
      sb.set_ring(base, size, cpl);
      reg_write(RegIrqEnable, irq_enable);
      sb.irq_enable = irq_enable;
      enable();
      $display("[%0d] ring of %0d at 0x%012h, completions at 0x%012h", sys.cycle, size, base, cpl);
    endtask

    task enable();
      sb.reopen_fetch();
      reg_write(RegCtrl, 32'h1);
    endtask

    // Fill a beat range with generated bfloat16 values and read them back
    function void load_halves(addr_t a, int unsigned count, ref logic [15:0] values[]);
      values = new[count];
      for (int unsigned b = 0; b < (count + 15) / 16; b++) begin
        beat_t beat;
        beat = mem.read_beat(a + b * 32);
        for (int e = 0; e < 16; e++) begin
          if (b * 16 + e < count) values[b*16+e] = beat[e*16+:16];
        end
      end
    endfunction

    // Write bytes from a 32-byte aligned address, junk after the last one in its beat
    function void write_code_beats(addr_t a, logic [7:0] bytes[]);
      int unsigned beats;
      beats = (bytes.size() + 31) / 32;
      for (int unsigned b = 0; b < beats; b++) begin
        beat_t beat;
        for (int i = 0; i < 32; i++) begin
          int unsigned n;
          n = b * 32 + i;
          beat[i*8+:8] = (n < bytes.size()) ? bytes[n] : 8'(rng.next());
        end
        mem.write_beat(a + b * 32, beat);
      end
    endfunction

    // Query and codebook of the improving order: LUT[m][r] orders with r
    function void write_improving(ion_pq_job_rec rec);
      int unsigned d;
      d = rec.job.dim / rec.job.subs;
      for (int unsigned e = 0; e < rec.job.dim; e++) begin
        logic [15:0] q;
        if (rec.job.l2) q = (e % d == 0) ? 16'h4380 : 16'h0000;
        else q = 16'h3F80;
        mem.write16(rec.query_addr + 2 * e, q);
      end
      for (int unsigned r = 0; r < PqCentroids; r++) begin
        for (int unsigned b = 0; b < rec.job.dim / 16; b++) begin
          beat_t beat;
          for (int e = 0; e < 16; e++) begin
            int unsigned el;
            el = b * 16 + e;
            beat[e*16+:16] = (el % d == 0) ? bf16_of(r) : 16'h0000;
          end
          mem.write_beat(rec.codebook_addr + (r * rec.job.dim / 16 + b) * 32, beat);
        end
      end
    endfunction

    // Rows of special values over a generated codebook
    function void write_special(ion_pq_job_rec rec);
      int unsigned d;
      int unsigned dim;
      addr_t cb;
      d = rec.job.dim / rec.job.subs;
      dim = rec.job.dim;
      cb = rec.codebook_addr;

      // Zero the special rows
      for (int unsigned r = 0; r < SpecialRows * 2 + 6; r++) begin
        for (int unsigned b = 0; b < dim / 16; b++) mem.write_beat(cb + (r * dim / 16 + b) * 32, '0);
      end

      // Row 1 all -0, row 2 and row 3 products below the normal range, row 4 past it
      for (int unsigned e = 0; e < dim; e++) mem.write16(cb + 2 * (1 * dim + e), 16'h8000);
      mem.write16(rec.query_addr + 0, 16'h1A40);
      mem.write16(cb + 2 * (2 * dim + 0), 16'h1A80);
      mem.write16(rec.query_addr + 2 * d, 16'h1A20);
      mem.write16(cb + 2 * (3 * dim + d), 16'h1B00);
      mem.write16(rec.query_addr + 2 * (2 * d), 16'h5F80);
      mem.write16(cb + 2 * (4 * dim + 2 * d), 16'h5F80);

      // Row 5 NaN, row 6 infinity, row 7 the largest bfloat16
      mem.write16(cb + 2 * (5 * dim + 1), 16'h7FC1);
      mem.write16(cb + 2 * (6 * dim + 0), 16'hFF80);
      mem.write16(rec.query_addr + 2 * (3 * d), 16'h0000);
      mem.write16(cb + 2 * (7 * dim + 3 * d), 16'h7F7F);

      // Rows 8 and up: subnormal elements and single tiny terms
      for (int unsigned r = SpecialRows; r < SpecialRows * 2; r++) begin
        for (int unsigned e = 0; e < dim; e++) begin
          mem.write16(cb + 2 * (r * dim + e), {1'(rng.next()), 8'h00, 7'(rng.range(1, 127))});
        end
      end
    endfunction

    // Codes of one segment
    function void make_codes(ion_pq_job_rec rec, ion_pq_segment s, int unsigned mode,
                             ref int unsigned serial, ref bit high_done);
      int unsigned subs;
      subs = rec.job.subs;
      s.codes = new[s.count * subs];
      foreach (s.codes[i]) s.codes[i] = 8'(rng.next());
      case (mode)
        CodesHigh: begin
          if (!high_done && s.count != 0) begin
            for (int unsigned i = 0; i < s.codes.size() && i < 64; i++) s.codes[i] = 8'(250 + i % 6);
            high_done = 1;
          end
        end
        CodesImproving: begin
          for (int unsigned i = 0; i < s.count; i++) begin
            for (int unsigned m = 0; m < subs; m++) s.codes[i*subs+m] = 8'((serial + m) / subs);
            serial++;
          end
        end
        CodesSpecial: begin
          for (int unsigned i = 0; i < s.count; i++) begin
            int unsigned pick;
            pick = rng.range(0, 9);
            if (pick < 5) begin
              int unsigned row;
              row = rng.range(0, SpecialRows * 2 - 1);
              for (int unsigned m = 0; m < subs; m++) s.codes[i*subs+m] = 8'(row);
            end else if (pick < 7) begin
              for (int unsigned m = 0; m < subs; m++) begin
                s.codes[i*subs+m] = 8'(rng.percent(50) ? rng.range(0, SpecialRows * 2 - 1) : 0);
              end
            end else if (pick < 8 && i > 0) begin
              for (int unsigned m = 0; m < subs; m++) s.codes[i*subs+m] = s.codes[(i-1)*subs+m];
            end
          end
        end
        default: ;
      endcase
    endfunction

    // Build a job in memory from its configuration; it is posted later
    function ion_pq_job_rec make_job(ion_pq_job_cfg cfg);
      ion_pq_job_rec rec;
      ion_pq_job job;
      int unsigned nsegs;
      int unsigned serial;
      bit high_done;
      rec = new();
      job_serial++;
      rec.name = cfg.name;
      rec.cookie = rng.next();
      rec.flags = {7'(rng.next()), cfg.l2};
      rec.dim_field = cfg.dim;
      rec.subs_field = cfg.subs;
      rec.k_field = cfg.k;
      nsegs = cfg.counts.size();
      rec.segs_field = nsegs;
      foreach (rec.reserved[i]) rec.reserved[i] = rng.next();
      rec.err = cfg.err;
      rec.err_code = cfg.err_code;

      job = new();
      job.dim = cfg.dim;
      job.subs = cfg.subs;
      job.l2 = cfg.l2;
      job.k = cfg.k;
      rec.job = job;

      // Query and codebook
      if (cfg.share != null) begin
        rec.query_addr = cfg.share.query_addr;
        rec.codebook_addr = cfg.share.codebook_addr;
        rec.query_key = cfg.share.query_key;
        rec.codebook_key = cfg.share.codebook_key;
      end else begin
        rec.query_addr = alloc(cfg.dim * 2, 32 * rng.range(1, 128));
        rec.codebook_addr = alloc(512 * cfg.dim, 32 * rng.range(1, 128));
        rec.query_key = $sformatf("%012h", rec.query_addr);
        rec.codebook_key = $sformatf("%012h", rec.codebook_addr);
        mem.add_generated(rec.query_addr, rec.query_addr + cfg.dim * 2, rng.next(), cfg.exp_lo,
                          cfg.exp_hi);
        mem.add_generated(rec.codebook_addr, rec.codebook_addr + 512 * cfg.dim, rng.next(),
                          cfg.exp_lo, cfg.exp_hi);
        if (cfg.value_mode == ValuesImproving) write_improving(rec);
        if (cfg.value_mode == ValuesSpecial) write_special(rec);
      end
      load_halves(rec.query_addr, cfg.dim, job.query);
      load_halves(rec.codebook_addr, PqCentroids * cfg.dim, job.codebook);

      // Segments, their codes and identifier rules
      rec.seg_addr = alloc(nsegs * PqSegBytes + 32, 32 * rng.range(1, 128));
      serial = 0;
      high_done = 0;
      for (int unsigned s = 0; s < nsegs; s++) begin
        ion_pq_segment sg;
        addr_t code;
        addr_t ids;
        int unsigned beats;
        sg = new();
        sg.count = cfg.counts[s];
        sg.id_array = (s < cfg.id_rule.size() && cfg.id_rule[s] >= 0) ? cfg.id_rule[s] : rng.range(0, 1);
        sg.id_base = rng.percent(20) ? 32'hFFFF_FFFF - rng.range(0, sg.count) : rng.next();
        make_codes(rec, sg, cfg.code_mode, serial, high_done);
        beats = (sg.count * cfg.subs + 31) / 32;
        if (cfg.cross_pages && beats > 1) code = alloc_across(beats * 32, 32 * rng.range(1, beats - 1));
        else code = alloc(beats * 32 + 32, 32 * rng.range(1, 64));
        write_code_beats(code, sg.codes);
        sg.ids = new[sg.id_array ? sg.count : 0];
        if (sg.id_array) begin
          if (cfg.cross_pages && sg.count > 1) ids = alloc_across(sg.count * 4, 4 * rng.range(1, sg.count - 1));
          else ids = alloc(sg.count * 4 + 32, 4 * rng.range(1, 512));
          foreach (sg.ids[i]) begin
            sg.ids[i] = rng.next();
            mem.write32(ids + 4 * i, sg.ids[i]);
          end
        end else begin
          ids = 48'(rng.next()) << 2;
        end
        rec.code_addr.push_back(code);
        rec.id_addr.push_back(ids);
        job.add_segment(sg);

        // Segment table entry, with junk in the ignored bits
        write64(rec.seg_addr + s * 32 + 0, with_junk(code | 48'(rng.range(0, 31))));
        mem.write32(rec.seg_addr + s * 32 + 8, {8'(rng.next()), 24'(sg.count)});
        mem.write32(rec.seg_addr + s * 32 + 12, {31'(rng.next()), sg.id_array});
        mem.write32(rec.seg_addr + s * 32 + 16, sg.id_base);
        mem.write32(rec.seg_addr + s * 32 + 20, rng.next());
        write64(rec.seg_addr + s * 32 + 24, with_junk(ids | 48'(rng.range(0, 3))));
      end

      // Result array
      if (cfg.cross_pages) rec.result_addr = alloc_across(cfg.k * 8 + 32, 32 * rng.range(1, 8));
      else rec.result_addr = alloc(cfg.k * 8 + 64, 32 * rng.range(1, 128));

      rec.query_field = with_junk(rec.query_addr);
      rec.codebook_field = with_junk(rec.codebook_addr);
      rec.seg_field = with_junk(rec.seg_addr);
      rec.result_field = with_junk(rec.result_addr);

      // An invalid field, where asked
      if (cfg.bad_field != 0) make_invalid(rec, cfg.bad_field);

      // The model's results and the planned outcome
      rec.exp_status = 0;
      if (rec.invalid) begin
        rec.exp_status = 32'h1;
        rec.exp_count = 0;
        rec.job = null;
        return rec;
      end
      model.run(job);
      rec.exp_count = job.count;
      plan_error(rec, cfg);
      rec.build_id_reads();
      return rec;
    endfunction

    // Spoil one field of the descriptor
    function void make_invalid(ion_pq_job_rec rec, int unsigned field);
      rec.invalid = 1;
      case (field)
        1: rec.dim_field = 96;
        2: rec.dim_field = 32;
        3: rec.dim_field = 512;
        4: rec.subs_field = 4;
        5: rec.subs_field = 64;
        6: rec.k_field = 0;
        7: rec.k_field = 257;
        8: rec.segs_field = 0;
        9: rec.segs_field = 65;
        10: rec.query_field[4:0] = 5'(rng.range(1, 31));
        11: rec.codebook_field[4:0] = 5'(rng.range(1, 31));
        12: rec.seg_field[4:0] = 5'(rng.range(1, 31));
        13: rec.result_field[4:0] = 5'(rng.range(1, 31));
        14: rec.subs_field = 12;
        default: rec.k_field = 16'hFFFF;
      endcase
    endfunction

    // Where the planned error lands, and the status it gives
    function void plan_error(ion_pq_job_rec rec, ion_pq_job_cfg cfg);
      int unsigned qb;
      int unsigned cbb;
      int unsigned code_total;
      qb = rec.job.dim / 16;
      cbb = 16 * rec.job.dim;
      code_total = 0;
      foreach (rec.job.segs[s]) code_total += (rec.job.segs[s].count * rec.job.subs + 31) / 32;
      case (cfg.err)
        ErrDesc: rec.exp_status = 32'h2;
        ErrSeg: begin
          int unsigned s;
          s = pick_where(cfg.err_where, rec.job.segs.size());
          rec.err_addr = rec.seg_addr + s * 32;
          errs.add(KindMeta, rec.err_addr, rec.err_addr + 32, cfg.err_code);
          rec.exp_status = 32'h4;
        end
        ErrQuery: begin
          rec.err_pos = pick_where(cfg.err_where, qb);
          rec.err_addr = rec.query_addr + rec.err_pos * 32;
          errs.add(KindRow, rec.err_addr, rec.err_addr + 32, cfg.err_code);
          rec.exp_status = 32'h8;
        end
        ErrCodebook: begin
          int unsigned b;
          b = pick_where(cfg.err_where, cbb);
          rec.err_pos = qb + b;
          rec.err_addr = rec.codebook_addr + b * 32;
          errs.add(KindRow, rec.err_addr, rec.err_addr + 32, cfg.err_code);
          rec.exp_status = 32'h10;
        end
        ErrCode: begin
          int unsigned b;
          if (code_total == 0) $fatal(1, "%s: a code read error needs items", cfg.name);
          b = pick_where(cfg.err_where, code_total);
          rec.err_pos = qb + cbb + b;
          rec.build_streams();
          rec.err_addr = rec.stream_beat(0, rec.err_pos);
          errs.add(KindRow, rec.err_addr, rec.err_addr + 32, cfg.err_code);
          rec.exp_status = 32'h20;
        end
        ErrIdRead: begin
          int unsigned ranks[$];
          for (int unsigned j = 0; j < rec.job.count; j++) begin
            if (rec.job.segs[rec.job.seg_of[j]].id_array) ranks.push_back(j);
          end
          if (ranks.size() == 0) $fatal(1, "%s: an identifier read error needs an identifier array", cfg.name);
          rec.err_addr = rec.id_beat(ranks[pick_where(cfg.err_where, ranks.size())]);
          errs.add(KindMeta, rec.err_addr, rec.err_addr + 32, cfg.err_code);
          rec.exp_status = 32'h40;
        end
        ErrResult: begin
          int unsigned beats;
          beats = (rec.job.count * 8 + 31) / 32;
          if (beats == 0) $fatal(1, "%s: a result write error needs results", cfg.name);
          rec.err_addr = rec.result_addr + pick_where(cfg.err_where, beats) * 32;
          errs.add(KindWrite, rec.err_addr, rec.err_addr + 32, cfg.err_code);
          rec.exp_status = 32'h80;
        end
        default: ;
      endcase
      if (rec.exp_status & PqStNoResults) rec.exp_count = 0;
    endfunction

    function int unsigned pick_where(int unsigned where, int unsigned n);
      if (n <= 1 || where == 0) return 0;
      if (where == 2) return n - 1;
      return n / 2;
    endfunction

    // Post one job: descriptor into its slot, then the doorbell
    task post(ion_pq_job_rec rec, bit ring_now = 1);
      addr_t slot;
      while (prod - cpl_idx_seen >= ring_size) begin
        logic [31:0] idx;

        // Ring for the jobs already written, which must complete to make room
        if (rung != prod) doorbell();
        reg_read(RegCplIdx, idx);
        note_cpl_idx(idx);
        if (prod - cpl_idx_seen >= ring_size) begin
          bit recovered;
          service_halt(recovered);
          repeat (50) @(posedge sys.clk);
        end
      end
      rec.index = prod;
      slot = ring_base + addr_t'(prod % ring_size) * PqDescBytes;
      mem.write16(slot + 0, rec.dim_field);
      mem.write8(slot + 2, rec.subs_field);
      mem.write8(slot + 3, rec.flags);
      mem.write16(slot + 4, rec.k_field);
      mem.write16(slot + 6, rec.segs_field);
      write64(slot + 8, rec.query_field);
      write64(slot + 16, rec.codebook_field);
      write64(slot + 24, rec.seg_field);
      write64(slot + 32, rec.result_field);
      mem.write32(slot + 40, rec.cookie);
      foreach (rec.reserved[i]) mem.write8(slot + 44 + i, rec.reserved[i]);
      if (rec.err == ErrDesc) begin
        rec.err_addr = slot + 32 * rng.range(0, 1);
        errs.add(KindDesc, rec.err_addr, rec.err_addr + 32, rec.err_code);
        halt_expected = 1;
      end
      if (rec.err == ErrCpl) begin
        rec.err_addr = cpl_base + addr_t'(prod % ring_size) * PqCplBytes;
        errs.add(KindWrite, rec.err_addr, rec.err_addr + 32, rec.err_code);
        halt_expected = 1;
      end
      sb.add_job(rec);
      prod++;
      if (ring_now) doorbell();
    endtask

    task doorbell();
      rung = prod;
      reg_write(RegProd, prod);
    endtask

    // Completion index as read: never ahead of the answered records, never back
    function void note_cpl_idx(logic [31:0] idx);
      ion_log::check(idx - cpl_idx_seen <= sb.cpl_answered - cpl_idx_seen, $sformatf(
                     "CPL_IDX reads %0d, after %0d answered completion writes (last read %0d)",
                     idx, sb.cpl_answered, cpl_idx_seen));
      if (idx - cpl_idx_seen <= prod - cpl_idx_seen) cpl_idx_seen = idx;
    endfunction

    // Wait for every posted job, recovering from the halts that were planned
    task wait_done(longint unsigned limit = 3_000_000);
      longint unsigned start;
      logic [31:0] data;
      bit recovered;
      start = sys.cycle;
      forever begin
        reg_read(RegCplIdx, data);
        note_cpl_idx(data);
        if (data == prod && sb.all_done()) break;
        service_halt(recovered);
        if (recovered) continue;
        if (sys.cycle - start > limit) begin
          ion_log::fail($sformatf("%0d of %0d jobs completed after %0d cycles", sb.cpl_answered,
                                  prod, limit));
          report_stall();
          break;
        end
        repeat (rng.range(100, 400)) @(posedge sys.clk);
      end

      // A planned halt may come with the last completion
      if (halt_expected) begin
        start = sys.cycle;
        do begin
          service_halt(recovered);
          if (!recovered) repeat (50) @(posedge sys.clk);
        end while (!recovered && sys.cycle - start < 20_000);
        ion_log::check(recovered, "no halt after a planned descriptor read or completion write error");
      end
    endtask

    // Recover a ring that halted and has finished its fetched jobs
    task automatic service_halt(output bit recovered);
      logic [31:0] data;
      recovered = 0;
      reg_read(RegStatus, data);
      if (data[3] && !data[2]) begin
        if (!halt_expected) ion_log::fail($sformatf("ring halted, STATUS 0x%08h", data));
        recover_halt(data);
        recovered = 1;
      end
    endtask

    // A halted ring: check its cause, then clear it and enable the ring again
    task recover_halt(logic [31:0] status);
      logic [31:0] data;
      int unsigned cons;
      $display("[%0d] ring halted, STATUS 0x%08h, after %0d completions", sys.cycle, status,
               sb.cpl_answered);
      ion_log::check(status[4] || status[5], $sformatf("halted STATUS 0x%08h names no cause", status));
      reg_read(RegIrqCause, data);
      ion_log::check(data[1], $sformatf("IRQ_CAUSE 0x%08h lacks the halt", data));
      expect_reg(RegError, sb.last_error, "ERROR after the halt");

      // A halted ring fetches nothing
      cons = sb.cons_seen;
      repeat (500) @(posedge sys.clk);
      ion_log::check(sb.cons_seen == cons, $sformatf("%0d descriptors fetched while halted",
                                                     sb.cons_seen - cons));
      expect_reg(RegCons, sb.cons_seen, "CONS while halted");
      reg_write(RegCtrl, 32'h0);
      reg_read(RegStatus, data);
      ion_log::check(data[5:3] == 0, $sformatf("STATUS 0x%08h after clearing the halt", data));
      halt_expected = 0;
      foreach (sb.jobs[j]) begin
        if (!sb.jobs[j].done && sb.jobs[j].err inside {ErrDesc, ErrCpl}) halt_expected = 1;
      end
      enable();
    endtask

    task report_stall();
      logic [31:0] data;
      reg_read(RegStatus, data);
      $display("[%0d] stall: STATUS 0x%08h, %0d reads and %0d writes outstanding, next completion %0d",
               sys.cycle, data, sb.reads_out, sb.wq.size(), sb.next_cpl);
      reg_read(RegCons, data);
      $display("  CONS %0d, PROD %0d", data, prod);
    endtask

    // Abort the ring and wait for its end
    task abort_ring(string what);
      logic [31:0] data;
      longint unsigned start;
      $display("[%0d] aborting the ring (%s)", sys.cycle, what);
      reg_write(RegCtrl, 32'h4);
      sb.note_abort();
      start = sys.cycle;
      forever begin
        reg_read(RegIrqCause, data);
        if (data[2]) break;
        if (sys.cycle - start > 500_000) begin
          ion_log::fail("abort never finished");
          report_stall();
          return;
        end
        repeat (50) @(posedge sys.clk);
      end
      reg_read(RegStatus, data);
      ion_log::check(data[0] == 0 && data[2] == 0, $sformatf("STATUS 0x%08h after the abort", data));
      ion_log::check(sb.all_fetched_done(), "abort finished with a fetched job not completed");
      sb.irq_clear_busy = 1;
      reg_write(RegIrqCause, 32'h4);
      repeat (16) @(posedge sys.clk);
      sb.irq_clear_busy = 0;
    endtask

    // Counters and interrupt once every posted job is done
    task check_idle(bit exact_counts = 1);
      logic [31:0] data;
      logic [31:0] hi;
      longint unsigned value;
      $display("[%0d] checking the registers at rest", sys.cycle);
      expect_reg(RegCplIdx, prod, "CPL_IDX at rest");
      expect_reg(RegCons, prod, "CONS at rest");
      expect_reg(RegProd, prod, "PROD at rest");
      expect_reg(RegJobs, sb.jobs_since_reset, "JOBS at rest");
      reg_read(RegStatus, data);
      ion_log::check(data[2] == 0 && data[3] == 0, $sformatf("STATUS 0x%08h at rest", data));
      expect_reg(RegError, sb.last_error, "ERROR at rest");
      if (exact_counts && sb.counts_exact) begin
        reg_read(RegItemsLo, data);
        reg_read(RegItemsHi, hi);
        value = {hi, data};
        ion_log::check(value == sb.items_scored, $sformatf("ITEMS reads %0d, %0d items were scored",
                                                           value, sb.items_scored));
        reg_read(RegInsertedLo, data);
        reg_read(RegInsertedHi, hi);
        value = {hi, data};
        ion_log::check(value >= sb.inserted_min && value <= sb.items_scored, $sformatf(
                       "INSERTED reads %0d, expected %0d to %0d", value, sb.inserted_min,
                       sb.items_scored));
      end
      reg_read(RegBusyLo, data);
      reg_read(RegBusyHi, hi);
      value = {hi, data};
      ion_log::check(value <= sys.cycle && (prod == 0 || value != 0), $sformatf(
                     "BUSY reads %0d after %0d cycles", value, sys.cycle));
      sb.final_checks();
    endtask

    // Interrupt line against the cause and enable bits
    task check_irq();
      logic [31:0] cause;
      $display("[%0d] checking the interrupt", sys.cycle);
      reg_read(RegIrqCause, cause);
      ion_log::check(cause[0] == (sb.cpl_since_clear != 0), $sformatf(
                     "IRQ_CAUSE 0x%08h after %0d completions since it was cleared", cause,
                     sb.cpl_since_clear));
      repeat (4) @(posedge sys.clk);
      ion_log::check(reg_vif.irq == ((cause & irq_enable) != 0), $sformatf(
                     "irq_o %0d with IRQ_CAUSE 0x%08h and IRQ_ENABLE 0x%08h", reg_vif.irq, cause,
                     irq_enable));
      reg_write(RegIrqEnable, 32'h0);
      sb.irq_enable = 0;
      repeat (4) @(posedge sys.clk);
      ion_log::check(reg_vif.irq == 0, "irq_o high with IRQ_ENABLE zero");
      reg_write(RegIrqEnable, irq_enable);
      sb.irq_enable = irq_enable;
      sb.irq_clear_busy = 1;
      reg_write(RegIrqCause, cause);
      sb.cpl_since_clear = 0;
      repeat (4) @(posedge sys.clk);
      expect_reg(RegIrqCause, 32'h0, "IRQ_CAUSE after writing its bits back");
      ion_log::check(reg_vif.irq == 0, "irq_o high after IRQ_CAUSE was cleared");
      sb.irq_clear_busy = 0;
    endtask

    // Random jobs
    function ion_pq_job_cfg random_cfg(string name, int unsigned max_items = 400,
                                       int unsigned max_segs = 6);
      ion_pq_job_cfg cfg;
      int unsigned nsegs;
      cfg = new(name, Dims[rng.range(0, 2)], Subs[rng.range(0, 2)], rng.range(0, 1),
                rng.percent(20) ? rng.range(1, 256) : rng.range(1, 24));
      nsegs = rng.percent(10) ? rng.range(1, 64) : rng.range(1, max_segs);
      for (int unsigned s = 0; s < nsegs; s++) begin
        cfg.counts.push_back(rng.percent(15) ? 0 : rng.range(1, nsegs > 8 ? 40 : max_items));
      end
      cfg.exp_lo = rng.range(100, 125);
      cfg.exp_hi = cfg.exp_lo + rng.range(0, 20);
      if (rng.percent(15)) begin
        cfg.value_mode = ValuesSpecial;
        cfg.code_mode = CodesSpecial;
      end
      cfg.cross_pages = rng.percent(20);
      return cfg;
    endfunction

    function int unsigned items_of(ion_pq_job_cfg cfg);
      int unsigned n;
      n = 0;
      foreach (cfg.counts[s]) n += cfg.counts[s];
      return n;
    endfunction

    // Post a list of jobs back to back and wait for them
    task run_jobs(ion_pq_job_rec recs[$]);
      foreach (recs[i]) post(recs[i], 0);
      doorbell();
      wait_done();
    endtask

    task run_cfgs(ion_pq_job_cfg cfgs[$]);
      ion_pq_job_rec recs[$];
      foreach (cfgs[i]) recs.push_back(make_job(cfgs[i]));
      run_jobs(recs);
    endtask

    function void open_dump();
      if (out_dir == "") return;
      sb.dump = new({out_dir, "/", test_name, ".dump"});
    endfunction

`include "ion_pq_tests.svh"

    task run();
      $display("test %s, seed %0d", test_name, seed);
      reset_dut(5, 0);
      open_dump();
      case (test_name)
        "smoke": test_smoke();
        "shapes": test_shapes();
        "k": test_k();
        "segments": test_segments();
        "order": test_order();
        "lut_race": test_lut_race();
        "special": test_special();
        "errors": test_errors();
        "abort": test_abort();
        "held_writes": test_held_writes();
        "reset": test_reset();
        "random": test_random();
        "rate": test_rate();
        default: ion_log::fail({"unknown test ", test_name});
      endcase
      sb.dump.close();
      jobs_total += sb.jobs_done;
      results_total += sb.results_checked;
      aborted_total += sb.jobs_aborted;
      $display("test %s: %0d jobs completed (%0d aborted), %0d results checked, at most %0d data beats outstanding",
               test_name, jobs_total, aborted_total, results_total, sb.max_data_beats_out);
      ion_log::check(ion_log::checks > 0 && jobs_total > 0, "the test made no checks");
      $display("%0d checks, %0d errors", ion_log::checks, ion_log::errors);
    endtask
  endclass

endpackage
