// PQ retrieval engine top-level tests, included in the environment class

    // Register port rules: unmapped addresses, read-only writes, strobes, refused ring writes
    task check_register_rules();
      logic [31:0] data;
      logic [1:0] resp;
      logic [11:0] unmapped[4] = '{12'h01C, 12'h044, 12'h060, 12'hFFC};
      $display("[%0d] checking the register port rules", sys.cycle);
      foreach (unmapped[i]) begin
        drv.read_resp({4'h0, unmapped[i]}, data, resp);
        ion_log::check(resp == RespSlvErr && data == 0, $sformatf(
                       "read of unmapped 0x%03h answered %0d with 0x%08h", unmapped[i], resp, data));
        drv.write_resp({4'h0, unmapped[i]}, 32'hFFFF_FFFF, 4'hF, resp);
        ion_log::check(resp == RespSlvErr, $sformatf("write of unmapped 0x%03h answered %0d",
                                                     unmapped[i], resp));
      end
      drv.write_resp({4'h0, RegId}, 32'h0, 4'hF, resp);
      ion_log::check(resp == RespOkay, $sformatf("write of ID answered %0d", resp));
      expect_reg(RegId, IdValue, "ID after a write");
      drv.write_resp({4'h0, RegCaps}, 32'h0, 4'hF, resp);
      expect_reg(RegCaps, 32'h003F_8100, "CAPS after a write");

      // Byte strobes select the bytes that change
      drv.write_resp({4'h0, RegIrqEnable}, 32'hFFFF_FF05, 4'h1, resp);
      reg_read(RegIrqEnable, data);
      ion_log::check(data[2:0] == 3'h5, $sformatf("IRQ_ENABLE 0x%08h after a one-byte write", data));
      drv.write_resp({4'h0, RegIrqEnable}, 32'h0000_0000, 4'hE, resp);
      reg_read(RegIrqEnable, data);
      ion_log::check(data[2:0] == 3'h5, $sformatf("IRQ_ENABLE 0x%08h after a write of its upper bytes", data));
      drv.write_resp({4'h0, RegRingSize}, 32'h0000_0010, 4'h1, resp);
      expect_reg(RegRingSize, 32'h10, "RING_SIZE after a one-byte write");
      drv.write_resp({4'h0, RegRingSize}, 32'h0000_0400, 4'h2, resp);
      expect_reg(RegRingSize, 32'h10, "RING_SIZE after a byte write that makes 0x410");
      drv.write_resp({4'h0, RegRingSize}, 32'hFFFF_0200, 4'h3, resp);
      expect_reg(RegRingSize, 32'h200, "RING_SIZE after a two-byte write");

      // Sizes that are not a power of two up to 65,536 are refused
      reg_write(RegRingSize, 32'h10);
      foreach (BadSizes[i]) begin
        reg_write(RegRingSize, BadSizes[i]);
        reg_read(RegStatus, data);
        ion_log::check(data[6], $sformatf("STATUS 0x%08h after RING_SIZE %0d", data, BadSizes[i]));
        expect_reg(RegRingSize, 32'h10, $sformatf("RING_SIZE after refusing %0d", BadSizes[i]));
      end
      reg_write(RegRingSize, 32'h1_0000);
      reg_read(RegStatus, data);
      ion_log::check(!data[6], $sformatf("STATUS 0x%08h after an accepted RING_SIZE", data));
      expect_reg(RegRingSize, 32'h1_0000, "RING_SIZE of 65,536");

      // An accepted ring write sets the indices to zero
      reg_write(RegProd, 32'd5);
      expect_reg(RegProd, 32'd5, "PROD while disabled");
      reg_write(RegRingSize, 32'd1);
      expect_reg(RegProd, 32'd0, "PROD after an accepted ring write");

      // Ring writes are refused while enabled
      reg_write(RegCtrl, 32'h3);
      reg_read(RegStatus, data);
      ion_log::check(data[1:0] == 2'b11, $sformatf("STATUS 0x%08h after enable and pause", data));
      reg_write(RegRingSize, 32'd8);
      reg_read(RegStatus, data);
      ion_log::check(data[6], $sformatf("STATUS 0x%08h after a ring write while enabled", data));
      expect_reg(RegRingSize, 32'd1, "RING_SIZE after a refused write");
      reg_write(RegCplBaseLo, 32'h1000);
      expect_reg(RegCplBaseLo, 32'h0, "CPL_BASE_LO after a refused write");
      reg_write(RegCtrl, 32'h0);
      reg_write(RegRingSize, 32'd8);
      reg_read(RegStatus, data);
      ion_log::check(data == 0, $sformatf("STATUS 0x%08h after an accepted ring write", data));
      reg_write(RegCtrl, 32'h4);
      expect_reg(RegCtrl, 32'h0, "CTRL after an abort of an idle ring");
    endtask

    // One small job of each metric
    task test_smoke();
      ion_pq_job_cfg cfg;
      ion_pq_job_cfg cfgs[$];
      check_reset_values();
      check_register_rules();
      expect_reg(RegIrqCause, 32'h4, "IRQ_CAUSE after the abort of an idle ring");
      reg_write(RegIrqCause, 32'h7);
      setup_ring(16);
      cfg = new("smoke-ip", 64, 8, 0, 10);
      cfg.counts = '{37, 0, 20};
      cfg.id_rule = '{0, 1, 1};
      cfgs.push_back(cfg);
      cfg = new("smoke-l2", 128, 16, 1, 5);
      cfg.counts = '{50};
      cfg.id_rule = '{1};
      cfgs.push_back(cfg);
      run_cfgs(cfgs);

      // Pause stops fetch only, and a doorbell while paused is kept
      $display("[%0d] a job posted while the ring is paused", sys.cycle);
      reg_write(RegCtrl, 32'h3);
      cfg = new("smoke-paused", 64, 16, 0, 3);
      cfg.counts = '{12};
      post(make_job(cfg));
      repeat (3000) @(posedge sys.clk);
      expect_reg(RegProd, prod, "PROD after a doorbell while paused");
      expect_reg(RegCons, prod - 1, "CONS while paused");
      reg_write(RegCtrl, 32'h1);
      wait_done();
      check_idle();
      check_irq();
    endtask

    // Every shape in both metrics
    task test_shapes();
      ion_pq_job_cfg cfgs[$];
      setup_ring(32);
      foreach (Dims[di]) begin
        foreach (Subs[si]) begin
          for (int l2 = 0; l2 < 2; l2++) begin
            ion_pq_job_cfg cfg;
            cfg = new($sformatf("shape-%0d-%0d-%s", Dims[di], Subs[si], l2 ? "l2" : "ip"),
                      Dims[di], Subs[si], l2, rng.range(1, 40));
            for (int s = rng.range(1, 3); s > 0; s--) cfg.counts.push_back(rng.range(20, 200));
            cfgs.push_back(cfg);
          end
        end
      end
      run_cfgs(cfgs);
      check_idle();
      check_irq();
    endtask

    // k of 1, 7, 100 and 256, and k past the job's items
    task test_k();
      ion_pq_job_cfg cfgs[$];
      ion_pq_job_cfg cfg;
      int unsigned ks[8] = '{1, 7, 100, 256, 50, 256, 256, 7};
      int unsigned items[8] = '{300, 300, 900, 1100, 20, 255, 257, 0};
      setup_ring(16);
      foreach (ks[i]) begin
        cfg = new($sformatf("k-%0d-of-%0d", ks[i], items[i]), Dims[i % 3], Subs[(i / 3) % 3],
                  i % 2, ks[i]);
        cfg.counts = '{items[i] / 2, 0, items[i] - items[i] / 2};
        cfgs.push_back(cfg);
      end
      run_cfgs(cfgs);
      check_idle();
    endtask

    // Segment counts, empty segments and jobs, partial beats, page crossings, identifier
    // rules at the largest latency, and the ring's wrap
    task test_segments();
      ion_pq_job_cfg cfgs[$];
      ion_pq_job_cfg cfg;
      setup_ring(16);

      // One, two and 64 segments, empty ones among them
      $display("[%0d] segment counts", sys.cycle);
      cfg = new("one-segment", 64, 8, 0, 12);
      cfg.counts = '{200};
      cfgs.push_back(cfg);
      cfg = new("two-segments", 128, 16, 1, 12);
      cfg.counts = '{100, 150};
      cfgs.push_back(cfg);
      cfg = new("64-segments", 64, 32, 0, 40);
      for (int s = 0; s < 64; s++) cfg.counts.push_back(rng.percent(25) ? 0 : rng.range(1, 20));
      cfgs.push_back(cfg);
      cfg = new("empty-between", 256, 16, 1, 9);
      cfg.counts = '{0, 30, 0, 0, 25, 0};
      cfgs.push_back(cfg);
      run_cfgs(cfgs);

      // Partial last beats
      $display("[%0d] partial last beats", sys.cycle);
      cfgs.delete();
      foreach (PartialCounts[i]) begin
        cfg = new($sformatf("partial-%0d", i), 64, Subs[i % 3], i % 2, 30);
        cfg.counts = '{PartialCounts[i], PartialCounts[(i + 1) % 8], 1};
        cfgs.push_back(cfg);
      end
      run_cfgs(cfgs);

      // Jobs of only empty segments between full jobs
      $display("[%0d] jobs of only empty segments", sys.cycle);
      cfgs.delete();
      for (int i = 0; i < 4; i++) begin
        cfg = new($sformatf("full-%0d", i), Dims[i % 3], Subs[(i + 1) % 3], i % 2, 15);
        cfg.counts = '{120, 80};
        cfgs.push_back(cfg);
        cfg = new($sformatf("empty-%0d", i), Dims[(i + 1) % 3], Subs[i % 3], (i + 1) % 2, 5);
        for (int s = (i == 2) ? 64 : i + 1; s > 0; s--) cfg.counts.push_back(0);
        cfgs.push_back(cfg);
      end
      run_cfgs(cfgs);

      // Code, identifier and result arrays across 4 KB pages
      $display("[%0d] arrays across pages", sys.cycle);
      cfgs.delete();
      for (int i = 0; i < 4; i++) begin
        cfg = new($sformatf("pages-%0d", i), Dims[i % 3], Subs[i % 3], i % 2, (i < 2) ? 256 : 60);
        cfg.counts = '{300, 40};
        cfg.id_rule = '{1, 1};
        cfg.cross_pages = 1;
        cfgs.push_back(cfg);
      end
      run_cfgs(cfgs);

      // Identifier arrays and bases mixed across back-to-back jobs at the largest latency
      $display("[%0d] identifier rules at the largest latency", sys.cycle);
      cfgs.delete();
      axi.lat_min = 290;
      axi.lat_max = 300;
      for (int i = 0; i < 8; i++) begin
        cfg = new($sformatf("ids-%0d", i), 64, Subs[i % 3], i % 2, rng.range(10, 40));
        cfg.counts = '{rng.range(20, 90), rng.range(20, 90)};
        cfg.id_rule = '{i % 2, (i / 2) % 2};
        cfgs.push_back(cfg);
      end
      run_cfgs(cfgs);
      axi.lat_min = 150;
      axi.lat_max = 300;
      check_idle();

      // Ring writes are refused while the ring is disabled but busy
      $display("[%0d] ring writes while busy", sys.cycle);
      begin
        ion_pq_job_rec busy;
        logic [31:0] data;
        cfg = new("busy", 128, 8, 1, 20);
        cfg.counts = '{2000, 2000};
        busy = make_job(cfg);
        post(busy);
        wait_phase(busy, "codebook");
        reg_write(RegCtrl, 32'h0);
        reg_read(RegStatus, data);
        ion_log::check(data[2:0] == 3'b100, $sformatf("STATUS 0x%08h of a disabled ring with a job", data));
        reg_write(RegRingSize, 32'd4);
        reg_read(RegStatus, data);
        ion_log::check(data[6], $sformatf("STATUS 0x%08h after a ring write while busy", data));
        expect_reg(RegRingSize, ring_size, "RING_SIZE after a ring write while busy");
        wait_done();
      end

      // The ring's wrap, with the ring across a page so that fetch bursts split there
      foreach (WrapSizes[w]) begin
        $display("[%0d] ring of %0d wrapping", sys.cycle, WrapSizes[w]);
        setup_ring(WrapSizes[w], (WrapSizes[w] > 2) ? 128 : 0);
        cfgs.delete();
        for (int i = 0; i < 3 * WrapSizes[w] + 2; i++) begin
          cfg = new($sformatf("wrap-%0d-%0d", WrapSizes[w], i), 64, Subs[i % 3], i % 2, 4);
          cfg.counts = '{rng.range(0, 40)};
          cfgs.push_back(cfg);
        end
        run_cfgs(cfgs);
        check_idle();
      end
      check_irq();
    endtask

    // A job for a second run over the same inputs, with its own result array
    function ion_pq_job_rec rerun_of(ion_pq_job_rec first);
      ion_pq_job_rec rec;
      rec = new();
      rec.name = {first.name, "-again"};
      rec.cookie = first.cookie;
      rec.flags = first.flags;
      rec.dim_field = first.dim_field;
      rec.subs_field = first.subs_field;
      rec.k_field = first.k_field;
      rec.segs_field = first.segs_field;
      rec.reserved = first.reserved;
      rec.query_field = first.query_field;
      rec.codebook_field = first.codebook_field;
      rec.seg_field = first.seg_field;
      rec.query_addr = first.query_addr;
      rec.codebook_addr = first.codebook_addr;
      rec.seg_addr = first.seg_addr;
      rec.code_addr = first.code_addr;
      rec.id_addr = first.id_addr;
      rec.query_key = first.query_key;
      rec.codebook_key = first.codebook_key;
      rec.invalid = first.invalid;
      rec.job = first.job;
      rec.exp_status = first.exp_status;
      rec.exp_count = first.exp_count;
      rec.err = ErrNone;
      rec.result_addr = alloc(rec.job.k * 8 + 64, 32 * rng.range(1, 128));
      rec.result_field = with_junk(rec.result_addr);
      rec.build_id_reads();
      return rec;
    endfunction

    // The same jobs under two memory seeds give the same results
    task test_order();
      ion_pq_job_rec first[$];
      ion_pq_job_rec second[$];
      setup_ring(8);
      for (int i = 0; i < 12; i++) begin
        ion_pq_job_cfg cfg;
        cfg = random_cfg($sformatf("order-%0d", i), 300, 5);
        first.push_back(make_job(cfg));
      end
      $display("[%0d] first run, memory latency %0d to %0d", sys.cycle, axi.lat_min, axi.lat_max);
      run_jobs(first);
      check_idle();

      // Another memory order
      setup_ring(8);
      axi.reseed(seed * 31 + 17);
      axi.lat_min = 10;
      axi.lat_max = 450;
      axi.interleave_pct = 40;
      axi.r_gap_pct = 20;
      axi.ar_stall_pct = 30;
      foreach (first[i]) second.push_back(rerun_of(first[i]));
      $display("[%0d] second run, memory latency %0d to %0d", sys.cycle, axi.lat_min, axi.lat_max);
      run_jobs(second);
      check_idle();

      // Compare the written bytes of the two runs
      foreach (first[i]) begin
        int unsigned n;
        bit same;
        n = 8 * first[i].record[2];
        same = first[i].record[1] == second[i].record[1] && first[i].record[2] == second[i].record[2];
        for (int unsigned b = 0; b < n && same; b++) begin
          addr_t a1;
          addr_t a2;
          a1 = first[i].result_addr + b;
          a2 = second[i].result_addr + b;
          if (!first[i].out_bytes.exists(a1) || !second[i].out_bytes.exists(a2) ||
              first[i].out_bytes[a1] != second[i].out_bytes[a2]) same = 0;
        end
        ion_log::check(same, $sformatf("%s gave other results under another memory order",
                                       first[i].describe()));
      end
    endtask

    // Back-to-back jobs whose first code beats hold codes 250 to 255, every shape and
    // metric; all shapes in turn with empty jobs between; items in improving order
    task test_lut_race();
      ion_pq_job_cfg cfgs[$];
      ion_pq_job_cfg cfg;
      setup_ring(64);
      $display("[%0d] first code beats of codes 250 to 255", sys.cycle);
      for (int round = 0; round < 2; round++) begin
        foreach (Dims[di]) begin
          foreach (Subs[si]) begin
            for (int l2 = 0; l2 < 2; l2++) begin
              cfg = new($sformatf("high-%0d-%0d-%s", Dims[di], Subs[si], l2 ? "l2" : "ip"),
                        Dims[di], Subs[si], l2, 12);
              cfg.counts = '{rng.range(8, 60)};
              if (round == 1) cfg.counts.push_back(rng.range(8, 60));
              cfg.code_mode = CodesHigh;
              cfgs.push_back(cfg);
            end
          end
        end
      end
      run_cfgs(cfgs);

      $display("[%0d] every shape in turn, with empty jobs between", sys.cycle);
      cfgs.delete();
      foreach (Dims[di]) begin
        foreach (Subs[si]) begin
          for (int l2 = 0; l2 < 2; l2++) begin
            cfg = new($sformatf("turn-%0d-%0d-%s", Dims[di], Subs[si], l2 ? "l2" : "ip"),
                      Dims[di], Subs[si], l2, 8);
            cfg.counts = '{0, rng.range(5, 40), 0};
            cfg.code_mode = CodesHigh;
            cfgs.push_back(cfg);
            cfg = new("turn-empty", Dims[2-di], Subs[2-si], !l2, 3);
            cfg.counts = '{0, 0};
            cfgs.push_back(cfg);
          end
        end
      end
      run_cfgs(cfgs);

      $display("[%0d] items in improving order", sys.cycle);
      cfgs.delete();
      foreach (Subs[si]) begin
        for (int l2 = 0; l2 < 2; l2++) begin
          int unsigned n;
          n = (255 * Subs[si] - Subs[si] + 1 < 1200) ? 255 * Subs[si] - Subs[si] + 1 : 1200;
          cfg = new($sformatf("improving-%0d-%s", Subs[si], l2 ? "l2" : "ip"), 128, Subs[si], l2,
                    100);
          cfg.counts = '{n / 3, n - n / 3};
          cfg.value_mode = ValuesImproving;
          cfg.code_mode = CodesImproving;
          cfgs.push_back(cfg);
        end
      end
      run_cfgs(cfgs);
      check_idle();
    endtask

    // NaN, infinities, zeros, products below and past the normal range, and ties
    task test_special();
      ion_pq_job_cfg cfgs[$];
      ion_pq_job_cfg cfg;
      setup_ring(16);
      foreach (Dims[di]) begin
        for (int l2 = 0; l2 < 2; l2++) begin
          cfg = new($sformatf("special-%0d-%s", Dims[di], l2 ? "l2" : "ip"), Dims[di],
                    Subs[(di + l2) % 3], l2, 60);
          cfg.counts = '{150, 0, 90};
          cfg.id_rule = '{1, 0, 1};
          cfg.value_mode = ValuesSpecial;
          cfg.code_mode = CodesSpecial;
          cfgs.push_back(cfg);
        end
      end
      run_cfgs(cfgs);
      check_idle();
    endtask

    // One error job followed at once by jobs checked bit for bit
    task error_case(ion_pq_err_e err, int unsigned where, logic [1:0] code, string label);
      ion_pq_job_cfg cfg;
      ion_pq_job_rec recs[$];
      cfg = new($sformatf("%s-%s", label, code == RespSlvErr ? "slverr" : "decerr"),
                Dims[rng.range(0, 1)], Subs[rng.range(0, 2)], rng.range(0, 1), 24);
      cfg.counts = '{rng.range(200, 500), rng.range(100, 300)};
      cfg.id_rule = '{1, 1};
      cfg.err = err;
      cfg.err_where = where;
      cfg.err_code = code;
      recs.push_back(make_job(cfg));
      for (int i = 0; i < 2; i++) begin
        cfg = random_cfg($sformatf("after-%s-%0d", label, i), 200, 3);
        recs.push_back(make_job(cfg));
      end
      $display("[%0d] %s with %s", sys.cycle, label, code == RespSlvErr ? "SLVERR" : "DECERR");
      run_jobs(recs);
    endtask

    task test_errors();
      ion_pq_job_cfg cfgs[$];
      ion_pq_job_cfg cfg;
      ion_pq_job_rec recs[$];
      setup_ring(16);
      for (int c = 0; c < 2; c++) begin
        logic [1:0] code;
        code = c ? RespDecErr : RespSlvErr;
        error_case(ErrDesc, 0, code, "descriptor");
        error_case(ErrSeg, 1, code, "segment-table");
        error_case(ErrQuery, 1, code, "query");
        error_case(ErrCodebook, 1, code, "codebook");
        error_case(ErrCode, 0, code, "first-code-beat");
        error_case(ErrCode, 1, code, "middle-code-beat");
        error_case(ErrCode, 2, code, "last-code-beat");
        error_case(ErrIdRead, 1, code, "identifier-read");
        error_case(ErrResult, 2, code, "result-write");
        error_case(ErrCpl, 0, code, "completion-write");
      end

      // Every kind of invalid descriptor among valid jobs
      $display("[%0d] invalid descriptors", sys.cycle);
      for (int f = 1; f <= 15; f++) begin
        cfg = new($sformatf("invalid-%0d", f), 64, 8, f % 2, 5);
        cfg.counts = '{10};
        cfg.bad_field = f;
        cfgs.push_back(cfg);
        if (f % 3 == 0) begin
          cfg = random_cfg($sformatf("valid-%0d", f), 100, 2);
          cfgs.push_back(cfg);
        end
      end
      run_cfgs(cfgs);

      // An invalid descriptor, then a failed descriptor read, behind a long job
      foreach (BehindLong[b]) begin
        recs.delete();
        $display("[%0d] %s behind a long job", sys.cycle, BehindLong[b] == ErrDesc ?
                 "failed descriptor read" : "invalid descriptor");
        cfg = new("long", 64, 8, b % 2, 100);
        cfg.counts = '{8192, 8192};
        recs.push_back(make_job(cfg));
        cfg = new("behind-long", 128, 16, 0, 3);
        cfg.counts = '{40};
        if (BehindLong[b] == ErrDesc) cfg.err = ErrDesc;
        else cfg.bad_field = 6;
        recs.push_back(make_job(cfg));
        cfg = new("after-long", 64, 16, 1, 7);
        cfg.counts = '{60};
        recs.push_back(make_job(cfg));
        run_jobs(recs);
      end

      // Abort a halted ring, then run the jobs that it had not fetched
      $display("[%0d] abort while halted", sys.cycle);
      recs.delete();
      cfg = new("halting", 64, 8, 0, 5);
      cfg.counts = '{30};
      cfg.err = ErrDesc;
      recs.push_back(make_job(cfg));
      for (int i = 0; i < 9; i++) recs.push_back(make_job(random_cfg($sformatf("after-halt-%0d", i), 100, 2)));
      foreach (recs[i]) post(recs[i], 0);
      doorbell();
      wait_halt();
      abort_ring("while halted");
      halt_expected = 0;
      begin
        logic [31:0] data;
        reg_read(RegStatus, data);
        ion_log::check(data[5:3] == 0, $sformatf("STATUS 0x%08h after the abort of a halted ring", data));
      end
      enable();
      wait_done();
      check_idle(0);
    endtask

    // Wait until the ring halts and its fetched jobs are done
    task wait_halt();
      logic [31:0] data;
      longint unsigned start;
      start = sys.cycle;
      forever begin
        reg_read(RegStatus, data);
        if (data[3] && !data[2]) return;
        if (sys.cycle - start > 200_000) begin
          ion_log::fail($sformatf("the ring never halted, STATUS 0x%08h", data));
          return;
        end
        repeat (100) @(posedge sys.clk);
      end
    endtask

    // Wait until a job reaches a phase
    task wait_phase(ion_pq_job_rec rec, string phase);
      int unsigned qb;
      int unsigned cbb;
      longint unsigned start;
      qb = rec.query_beats();
      cbb = rec.codebook_beats();
      start = sys.cycle;
      forever begin
        @(posedge sys.clk);
        if (sys.cycle - start > 1_000_000) begin
          ion_log::fail($sformatf("%s never reached its %s phase", rec.describe(), phase));
          return;
        end
        case (phase)
          "segment table": if (rec.seg_read > 0) return;
          "query": if (rec.data_read > 0) return;
          "codebook": if (rec.data_read > qb + 64) return;
          "codes": if (rec.data_read > qb + cbb + 64) return;
          "drain": if (rec.data_beats == rec.data_total) return;
          "writes": if (rec.result_writes > 0) return;
          default: return;
        endcase
      end
    endtask

    // Abort during each phase of a long job, then run a job checked bit for bit
    task test_abort();
      ion_pq_job_cfg cfg;
      ion_pq_job_rec recs[$];
      ion_pq_job_rec follow[$];
      setup_ring(16);
      foreach (AbortPhases[p]) begin
        string phase;
        bit hold;
        bit paused;
        phase = AbortPhases[p];
        paused = p == $size(AbortPhases) - 1;
        if (paused) phase = "codes";
        hold = phase inside {"segment table", "query"};
        recs.delete();
        cfg = new($sformatf("abort-%0d", p), 128, 16, p % 2, 256);
        cfg.counts = '{3000, 3000};
        cfg.id_rule = '{1, 0};
        recs.push_back(make_job(cfg));
        cfg = random_cfg($sformatf("abort-%0d-second", p), 300, 3);
        recs.push_back(make_job(cfg));
        if (phase == "writes") begin
          axi.b_delay_min = 400;
          axi.b_delay_max = 800;
        end
        foreach (recs[i]) post(recs[i], 0);
        doorbell();
        wait_phase(recs[0], phase);

        // Hold the read address channel a while, so that the abort lands in a short phase
        if (hold) axi.ar_hold = 1;
        if (paused) reg_write(RegCtrl, 32'h3);
        fork
          begin
            abort_ring(paused ? "codes, while paused" : phase);
          end
          begin
            repeat (300) @(posedge sys.clk);
            axi.ar_hold = 0;
          end
        join
        axi.b_delay_min = 0;
        axi.b_delay_max = 20;
        enable();
        wait_done();
        follow.delete();
        for (int i = 0; i < 2; i++) follow.push_back(make_job(random_cfg($sformatf("after-abort-%0d-%0d", p, i), 200, 3)));
        run_jobs(follow);
      end
      check_idle(0);
    endtask

    // Write responses held back while short jobs follow a long one
    task test_held_writes();
      ion_pq_job_cfg cfgs[$];
      ion_pq_job_cfg cfg;
      setup_ring(32);
      for (int round = 0; round < 2; round++) begin
        $display("[%0d] write responses held %0d to %0d cycles", sys.cycle, 2000, 4000);
        axi.b_delay_min = 2000;
        axi.b_delay_max = 4000;
        cfgs.delete();
        cfg = new($sformatf("held-long-%0d", round), 64, 8, round, 256);
        cfg.counts = '{3000, 3000};
        cfg.id_rule = '{1, 1};
        cfgs.push_back(cfg);
        for (int i = 0; i < 10; i++) begin
          cfg = new($sformatf("held-short-%0d-%0d", round, i), Dims[i % 3], Subs[i % 3], i % 2,
                    (i % 3 == 0) ? 3 : 1);
          cfg.counts = '{rng.range(1, 150)};
          cfg.id_rule = '{i % 2};
          cfgs.push_back(cfg);
        end
        run_cfgs(cfgs);
      end
      axi.b_delay_min = 0;
      axi.b_delay_max = 20;
      check_idle();
    endtask

    // Reset with reads, identifier reads or write responses outstanding
    task test_reset();
      ion_pq_job_cfg cfg;
      ion_pq_job_rec recs[$];
      ion_pq_job_cfg cfgs[$];
      foreach (ResetPoints[r]) begin
        setup_ring(8);
        recs.delete();
        if (ResetPoints[r] == "writes") begin
          axi.b_delay_min = 300;
          axi.b_delay_max = 600;
        end
        cfg = new($sformatf("reset-%0d", r), 128, 8, r % 2, 200);
        cfg.counts = '{2500, 1500};
        cfg.id_rule = '{1, 1};
        recs.push_back(make_job(cfg));
        recs.push_back(make_job(random_cfg($sformatf("reset-%0d-second", r), 300, 3)));
        foreach (recs[i]) post(recs[i], 0);
        doorbell();
        wait_phase(recs[0], ResetPoints[r]);
        if (ResetPoints[r] != "writes") begin
          while (sb.reads_out < 8) @(posedge sys.clk);
        end
        $display("[%0d] reset in the %s phase with %0d reads and %0d writes outstanding",
                 sys.cycle, ResetPoints[r], sb.reads_out, sb.wq.size());
        axi.b_delay_min = 0;
        axi.b_delay_max = 20;
        reset_dut(rng.range(1, 20), 1);
        check_reset_values();

        // Jobs after the reset are checked bit for bit
        setup_ring(8);
        cfgs.delete();
        for (int i = 0; i < 3; i++) cfgs.push_back(random_cfg($sformatf("after-reset-%0d-%0d", r, i), 200, 3));
        run_cfgs(cfgs);
        check_idle();
      end
    endtask

    // Random jobs with errors, invalid descriptors and aborts
    task test_random();
      setup_ring(8);
      for (int batch = 0; batch < 6; batch++) begin
        ion_pq_job_rec recs[$];
        bit with_abort;
        with_abort = batch % 3 == 1;
        for (int i = 0; i < 8; i++) begin
          ion_pq_job_cfg cfg;
          cfg = random_cfg($sformatf("random-%0d-%0d", batch, i), 500, 6);
          if (rng.percent(6)) cfg.bad_field = rng.range(1, 15);
          else if (rng.percent(25) && items_of(cfg) != 0) begin
            int unsigned pick;
            pick = rng.range(0, with_abort ? 5 : 7);
            cfg.err_code = rng.percent(50) ? RespSlvErr : RespDecErr;
            cfg.err_where = rng.range(0, 2);
            case (pick)
              0: cfg.err = ErrSeg;
              1: cfg.err = ErrQuery;
              2: cfg.err = ErrCodebook;
              3: cfg.err = ErrCode;
              4: begin
                cfg.err = ErrIdRead;
                foreach (cfg.counts[s]) cfg.id_rule.push_back(1);
              end
              5: cfg.err = ErrResult;
              6: cfg.err = ErrDesc;
              default: cfg.err = ErrCpl;
            endcase
          end
          recs.push_back(make_job(cfg));
        end
        if (!with_abort) begin
          run_jobs(recs);
          continue;
        end

        // Abort at a random time, then enable the ring again
        fork
          begin
            foreach (recs[i]) post(recs[i]);
          end
          begin
            repeat (rng.range(500, 20000)) @(posedge sys.clk);
            abort_ring("random time");
            enable();
          end
        join
        wait_done();
      end
      check_idle(0);
      check_irq();
    endtask

    // Read channel use during the scan of long jobs, and over back-to-back jobs
    task test_rate();
      ion_pq_job_cfg cfg;
      ion_pq_job_rec recs[$];
      longint unsigned first;
      longint unsigned last;
      longint unsigned beats;
      real share;
      setup_ring(64);
      axi.lat_min = 150;
      axi.lat_max = 300;
      foreach (Subs[si]) begin
        ion_pq_job_rec rec;
        cfg = new($sformatf("rate-%0d", Subs[si]), 128, Subs[si], si % 2, 100);
        for (int s = 0; s < 8; s++) cfg.counts.push_back(8192);
        cfg.id_rule = '{0, 0, 0, 0, 0, 0, 0, 0};
        rec = make_job(cfg);
        recs.delete();
        recs.push_back(rec);
        run_jobs(recs);
        share = 100.0 * rec.code_beats / real'(rec.code_last - rec.code_first + 1);
        $display("pq-rate: M = %0d, 65,536 items in 8 segments, k = 100: code beats fill %0.1f%% of the read data cycles of the scan (%0d beats in %0d cycles, target 85%%)",
                 Subs[si], share, rec.code_beats, rec.code_last - rec.code_first + 1);
        ion_log::check(share >= 85.0, $sformatf(
                       "code beats fill %0.1f%% of the scan's read data cycles for M = %0d, below the target of 85%%",
                       share, Subs[si]));
      end

      // 32 back-to-back jobs of 4,096 items at D = 128
      recs.delete();
      for (int i = 0; i < 32; i++) begin
        cfg = new($sformatf("rate-job-%0d", i), 128, 16, i % 2, 100);
        cfg.counts = '{1024, 1024, 1024, 1024};
        cfg.id_rule = '{0, 0, 0, 0};
        recs.push_back(make_job(cfg));
      end
      run_jobs(recs);
      first = recs[0].data_first;
      last = 0;
      beats = 0;
      foreach (recs[i]) begin
        if (recs[i].data_last > last) last = recs[i].data_last;
        beats += recs[i].data_beats;
      end
      share = 100.0 * beats / real'(last - first + 1);
      $display("pq-rate: 32 back-to-back jobs of 4,096 items at D = 128, M = 16: data beats fill %0.1f%% of the read data cycles (%0d beats in %0d cycles)",
               share, beats, last - first + 1);
      check_idle();
    endtask
