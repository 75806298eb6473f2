// PQ reference model checks

module tb_ion_pq_ref;

  import ion_pq_fp_dpi_pkg::*;
  import ion_pq_ref_pkg::*;

  ion_pq_model model;
  logic [31:0] none[$];
  int passed;
  int failed;
  longint unsigned rng_state;

  function automatic void expect_word(string name, logic [31:0] got, logic [31:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $error("%s: got 0x%08h, expected 0x%08h", name, got, want);
    end
  endfunction

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  // Make a job whose codebook is zero except element 0 of each subspace
  function automatic ion_pq_job flat_job(int unsigned dim, int unsigned subs, bit l2,
                                         int unsigned k);
    ion_pq_job job;
    job = new();
    job.dim = dim;
    job.subs = subs;
    job.l2 = l2;
    job.k = k;
    job.query = new[dim];
    foreach (job.query[e]) job.query[e] = 16'h3F80;
    job.codebook = new[PqCentroids * dim];
    foreach (job.codebook[i]) job.codebook[i] = 16'h0000;
    return job;
  endfunction

  function automatic void set_element0(ion_pq_job job, int unsigned m, int unsigned r,
                                       logic [15:0] value);
    job.codebook[r*job.dim+m*job.width()] = value;
  endfunction

  // Add a segment whose items have code0 in subspace 0 and rest elsewhere
  function automatic ion_pq_segment add_items(ion_pq_job job, int unsigned code0[$],
                                              int unsigned rest[$], bit id_array,
                                              logic [31:0] id_base, logic [31:0] ids[$]);
    ion_pq_segment s;
    s = new();
    s.count = code0.size();
    s.id_array = id_array;
    s.id_base = id_base;
    s.codes = new[s.count * job.subs];
    foreach (code0[i]) begin
      for (int unsigned m = 0; m < job.subs; m++) begin
        s.codes[i*job.subs+m] = (m == 0) ? 8'(code0[i]) : 8'(rest[i]);
      end
    end
    s.ids = new[s.count];
    foreach (s.ids[i]) s.ids[i] = (i < ids.size()) ? ids[i] : 32'h0;
    job.add_segment(s);
    return s;
  endfunction

  // Compare the model's results with a hand-made list
  function automatic void expect_results(string name, ion_pq_job job, logic [31:0] scores[$],
                                         logic [31:0] ids[$]);
    if (job.count != scores.size()) begin
      failed++;
      $error("%s: %0d results, expected %0d", name, job.count, scores.size());
      return;
    end
    passed++;
    foreach (scores[j]) begin
      expect_word($sformatf("%s rank %0d score", name, j), job.score[j], scores[j]);
      expect_word($sformatf("%s rank %0d identifier", name, j), job.id[j], ids[j]);
    end
  endfunction

  // Hand case of ranking: ties, NaN, both zeros, identifier wrap and arrays
  task automatic check_ranking(bit l2);
    ion_pq_job job;
    ion_pq_segment s;
    string name;
    name = l2 ? "ranking l2" : "ranking ip";
    job = flat_job(64, 8, l2, 10);
    for (int r = 0; r < 254; r++) set_element0(job, 0, r, ion_pq_to_bf16_int(r));
    set_element0(job, 0, 255, 16'h7FC0);
    for (int m = 0; m < 8; m++) begin
      for (int e = 0; e < 8; e++) job.codebook[254*64+m*8+e] = 16'h8000;
    end
    s = add_items(job, '{5, 9, 9, 1, 254, 0}, '{0, 0, 0, 0, 254, 0}, 0, 32'hFFFF_FFFE, none);
    s = add_items(job, '{9, 255, 0, 7}, '{0, 0, 0, 0}, 1, 0, '{32'h11, 32'h22, 32'h33, 32'h44});
    model.run(job);
    if (!l2) begin
      expect_results(name, job, '{32'h4110_0000, 32'h4110_0000, 32'h4110_0000, 32'h40E0_0000,
                                  32'h40A0_0000, 32'h3F80_0000, 32'h8000_0000, 32'h0000_0000,
                                  32'h0000_0000, PqCanonNan},
                     '{32'hFFFF_FFFF, 32'h0000_0000, 32'h11, 32'h44, 32'hFFFF_FFFE,
                       32'h0000_0001, 32'h0000_0002, 32'h0000_0003, 32'h33, 32'h22});
    end else begin
      // r * r - 2r for the element, +0 for the rest
      expect_results(name, job, '{32'hBF80_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000,
                                  32'h4170_0000, 32'h420C_0000, 32'h427C_0000, 32'h427C_0000,
                                  32'h427C_0000, PqCanonNan},
                     '{32'h0000_0001, 32'h0000_0002, 32'h0000_0003, 32'h33, 32'hFFFF_FFFE,
                       32'h44, 32'hFFFF_FFFF, 32'h0000_0000, 32'h11, 32'h22});
    end

    // Keep fewer than the items, then more
    job.k = 3;
    model.run(job);
    expect_word({name, " count of k = 3"}, job.count, 3);
    job.k = 256;
    model.run(job);
    expect_word({name, " count of k past the items"}, job.count, 10);
  endtask

  // Small integers are exact in bfloat16
  function automatic logic [15:0] ion_pq_to_bf16_int(int value);
    shortreal f;
    f = shortreal'(value);
    return 16'($shortrealtobits(f) >> 16);
  endfunction

  // Hand case of the two trees
  task automatic check_trees();
    ion_pq_job job;
    ion_pq_segment s;
    logic [15:0] values[8];
    values = '{16'h4B80, 16'h3F80, 16'h3F80, 16'hCB80, 16'h3F80, 16'h0000, 16'h0000, 16'h0000};

    // Scores: subspace m of row 1 holds values[m] as its element 0
    job = flat_job(64, 8, 0, 4);
    for (int m = 0; m < 8; m++) set_element0(job, m, 1, values[m]);

    // Entry: the eight elements of subspace 0 of row 2
    for (int e = 0; e < 8; e++) job.codebook[2*64+e] = values[e];
    s = add_items(job, '{1}, '{1}, 0, 32'h100, none);
    model.run(job);
    expect_word("entry tree of d = 8", job.lut[0*256+2], 32'h4000_0000);
    expect_word("score tree of M = 8", job.score[0], 32'h4000_0000);
    expect_word("entry of a -0 subspace", job.lut[1*256+0], 32'h0000_0000);
  endtask

  // Entries with products below and past the normal range, both metrics
  task automatic check_pq6();
    ion_pq_job job;
    ion_pq_segment s;
    for (int l2 = 0; l2 < 2; l2++) begin
      job = flat_job(64, 32, l2, 1);
      job.query[0] = 16'h1A40;
      job.query[1] = 16'h0000;
      job.query[2] = 16'h5F80;
      job.query[3] = 16'h0000;
      job.codebook[7*64+0] = 16'h1A80;
      job.codebook[7*64+2] = 16'h5F80;
      s = add_items(job, '{7}, '{7}, 0, 0, none);
      model.run(job);
      expect_word($sformatf("metric %0d entry of 1.5*2^-75 and 2^-74", l2), job.lut[0*256+7],
                  l2 ? 32'h8000_0001 : 32'h0000_0002);
      expect_word($sformatf("metric %0d entry of 2^64 and 2^64", l2), job.lut[1*256+7],
                  l2 ? PqCanonNan : 32'h7F80_0000);
    end
  endtask

  // Order map of the specification's rules
  task automatic check_order_map();
    expect_word("map l2 +0", ion_pq_model::order_map(1, 32'h0), 32'h8000_0000);
    expect_word("map l2 -0", ion_pq_model::order_map(1, 32'h8000_0000), 32'h8000_0000);
    expect_word("map l2 1", ion_pq_model::order_map(1, 32'h3F80_0000), 32'hBF80_0000);
    expect_word("map l2 -1", ion_pq_model::order_map(1, 32'hBF80_0000), 32'h407F_FFFF);
    expect_word("map l2 NaN", ion_pq_model::order_map(1, PqCanonNan), 32'hFFFF_FFFF);
    expect_word("map l2 -inf", ion_pq_model::order_map(1, 32'hFF80_0000), 32'h007F_FFFF);
    expect_word("map ip 1", ion_pq_model::order_map(0, 32'h3F80_0000), 32'h407F_FFFF);
    expect_word("map ip -0", ion_pq_model::order_map(0, 32'h8000_0000), 32'h7FFF_FFFF);
    expect_word("map ip NaN", ion_pq_model::order_map(0, 32'hFFC0_0000), 32'hFFFF_FFFF);
    expect_word("map ip +inf", ion_pq_model::order_map(0, 32'h7F80_0000), 32'h007F_FFFF);
  endtask

  // Steps over DPI, as the model calls them
  task automatic check_steps();
    int unsigned v[32];
    expect_word("dpi mul", ion_pq_mul(16'h1A40, 16'h1A80), 32'h0000_0002);
    expect_word("dpi mul2", ion_pq_mul2(16'h1A40, 16'h1A80), 32'h8000_0003);
    expect_word("dpi term l2", ion_pq_term(1, 16'h5F80, 16'h5F80), PqCanonNan);
    expect_word("dpi add", ion_pq_add(32'h8000_0000, 32'h8000_0000), 32'h8000_0000);
    foreach (v[i]) v[i] = 0;
    v[0] = 32'h4B80_0000;
    v[1] = 32'h3F80_0000;
    v[2] = 32'h3F80_0000;
    v[3] = 32'hCB80_0000;
    expect_word("dpi pair", ion_pq_pair(4, v), 32'h3F80_0000);
  endtask

  // Random value with specials now and then
  function automatic logic [15:0] random_bf16(int unsigned special_pm);
    int unsigned pick;
    pick = next_random() % 1000;
    if (pick < special_pm) begin
      case (next_random() % 8)
        0: return 16'h7FC0;
        1: return 16'h7F80;
        2: return 16'hFF80;
        3: return 16'h8000;
        4: return 16'h0000;
        5: return 16'(next_random() % 128) | 16'(next_random() % 2) << 15;
        6: return {1'(next_random()), 8'(1 + next_random() % 30), 7'(next_random())};
        default: return {1'(next_random()), 8'(200 + next_random() % 54), 7'(next_random())};
      endcase
    end
    return {1'(next_random()), 8'(110 + next_random() % 30), 7'(next_random())};
  endfunction

  // Random jobs of the model alone, dumped for the replay
  task automatic random_jobs(string path, int count);
    ion_pq_dump dump;
    int unsigned dims[3] = '{64, 128, 256};
    int unsigned subs[3] = '{8, 16, 32};
    dump = new(path);
    for (int n = 0; n < count; n++) begin
      ion_pq_job job;
      int unsigned special_pm;
      int unsigned nsegs;
      int unsigned idfail[$];
      job = new();
      job.dim = dims[next_random() % 3];
      job.subs = subs[next_random() % 3];
      job.l2 = next_random() % 2;
      job.k = (next_random() % 4 == 0) ? 1 + next_random() % 256 : 1 + next_random() % 20;
      special_pm = (n % 3 == 0) ? 20 : 0;
      job.query = new[job.dim];
      foreach (job.query[e]) job.query[e] = random_bf16(special_pm);
      job.codebook = new[PqCentroids * job.dim];
      foreach (job.codebook[i]) job.codebook[i] = random_bf16(special_pm);
      nsegs = 1 + next_random() % 5;
      for (int unsigned s = 0; s < nsegs; s++) begin
        ion_pq_segment sg;
        sg = new();
        sg.count = (next_random() % 5 == 0) ? 0 : next_random() % 300;
        sg.id_array = next_random() % 2;
        sg.id_base = next_random();
        sg.codes = new[sg.count * job.subs];
        foreach (sg.codes[i]) sg.codes[i] = next_random();
        sg.ids = new[sg.id_array ? sg.count : 0];
        foreach (sg.ids[i]) sg.ids[i] = next_random();
        job.add_segment(sg);
      end
      model.run(job);
      dump.write_job($sformatf("model-%0d", n), job, $sformatf("q%0d", n), $sformatf("c%0d", n),
                     0, job.count, job.score, job.id, idfail);
    end
    dump.close();
    $display("wrote %0d random jobs to %s", count, path);
  endtask

  initial begin
    string dump_path;
    model = new();
    rng_state = 64'h9E37_79B9_7F4A_7C15;
    passed = 0;
    failed = 0;
    $display("checking the binary32 steps over DPI");
    check_steps();
    $display("checking the order map");
    check_order_map();
    $display("checking the lookup table and score trees");
    check_trees();
    $display("checking products below and past the normal range");
    check_pq6();
    $display("checking the ranking of both metrics");
    check_ranking(0);
    check_ranking(1);
    if ($value$plusargs("dump=%s", dump_path)) random_jobs(dump_path, 48);
    $display("%0d checks, %0d errors", passed + failed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "model checks failed");
    $finish;
  end

endmodule
