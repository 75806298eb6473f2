// Reference model checks

module tb_ion_ref;

  import ion_ref_pkg::*;

  ion_ref_model model;
  int passed;
  int failed;

  // Compare one value
  function automatic void expect_word(string name, logic [31:0] got, logic [31:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $error("%s: got 0x%08h, expected 0x%08h", name, got, want);
    end
  endfunction

  // Pool a bag of rows whose elements are all the same value
  function automatic logic [31:0] pool_flat(int mode, logic [15:0] values[$],
                                            logic [15:0] weights[$]);
    logic [15:0] rows[$][$];
    logic [31:0] result[$];
    foreach (values[i]) begin
      logic [15:0] row[$];
      for (int e = 0; e < 64; e++) row.push_back(values[i]);
      rows.push_back(row);
    end
    model.pool_bag(mode, 64, rows, weights, result);
    for (int e = 1; e < 64; e++) begin
      if (result[e] !== result[0]) begin
        failed++;
        $error("element %0d differs from element 0", e);
      end
    end
    return result[0];
  endfunction

  // Pool a bag of Q8 rows whose codes are all the same, one (code, scale, bias) per row
  function automatic logic [31:0] pool_flat_q8(int mode, logic [7:0] codes[$],
                                               logic [31:0] scales[$], logic [31:0] biases[$],
                                               logic [15:0] weights[$]);
    logic [31:0] rows[$][$];
    logic [31:0] result[$];
    foreach (codes[i]) begin
      logic [7:0] row_codes[$];
      logic [31:0] x[$];
      for (int e = 0; e < 16; e++) row_codes.push_back(codes[i]);
      model.dequant_row(row_codes, scales[i], biases[i], x);
      rows.push_back(x);
    end
    model.pool_bag_q8(mode, 16, rows, weights, result);
    for (int e = 1; e < 16; e++) begin
      if (result[e] !== result[0]) begin
        failed++;
        $error("element %0d differs from element 0", e);
      end
    end
    return result[0];
  endfunction

  // Write one Q8 row: codes, then scale and bias after the last code
  function automatic void write_q8_row(ion_mem mem, addr_t row_addr, int unsigned dim,
                                       logic [7:0] codes[$], logic [31:0] scale,
                                       logic [31:0] bias);
    for (int e = 0; e < dim; e++) mem.write8(row_addr + e, codes[e]);
    mem.write32(row_addr + dim, scale);
    mem.write32(row_addr + dim + 4, bias);
  endfunction

  // Build a small job in memory and evaluate it
  function automatic ion_job_expect run_job(ion_mem mem, ion_err_map errs, ion_version v,
                                            int mode, logic [31:0] offsets[$],
                                            logic [31:0] indices[$], int unsigned num_indices,
                                            addr_t weight_addr = 48'h3000,
                                            logic [15:0] weight = 16'h3F80);
    ion_job_desc d;
    d = new();
    d.table_id = v.table_id;
    d.mode = mode;
    d.fmt = 0;
    d.num_bags = offsets.size() - 1;
    d.offsets_addr = 48'h1000;
    d.index_addr = 48'h2000;
    d.weight_addr = weight_addr;
    d.out_addr = 48'h10_0000;
    d.out_stride = 4 * v.dim;
    d.num_indices = num_indices;
    d.cookie = 32'hC0DE_0001;
    foreach (offsets[i]) mem.write32(d.offsets_addr + 4 * i, offsets[i]);
    foreach (indices[i]) begin
      mem.write32(d.index_addr + 4 * i, indices[i]);
      mem.write16(d.weight_addr + 2 * i, weight);
    end
    d.store(mem, 48'h400, 32'h0);
    return model.eval_job(mem, errs, 2, 5, 48'h400, 48'h800, v);
  endfunction

  initial begin
    logic [15:0] none[$];
    ion_mem mem;
    ion_err_map errs;
    ion_version v;
    ion_job_expect x;
    logic [31:0] row_value;
    logic [31:0] long_indices[$];
    logic [31:0] unused_indices[$];
    ion_ring_ref ring;
    ion_version q;
    logic [7:0] codes[$];
    logic [31:0] q8_empty[$][$];
    logic [31:0] q8_result[$];

    model = new();

    // Check bag arithmetic on hand-computed cases
    $display("checking pool_bag");
    expect_word("sum 1+1+1", pool_flat(0, '{16'h3F80, 16'h3F80, 16'h3F80}, none), 32'h4040_0000);
    expect_word("empty bag", pool_flat(0, none, none), 32'h0);
    expect_word("empty max bag", pool_flat(2, none, none), 32'h0);
    expect_word("opposite large values",
                pool_flat(0, '{16'h7180, 16'hF180, 16'h3F80}, none), 32'h3F80_0000);
    expect_word("kahan compensation through the tree",
                pool_flat(0, '{16'h3F80, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0,
                               16'h3380}, none), 32'h3F80_0000);
    expect_word("single -0 passes as +0", pool_flat(0, '{16'h8000}, none), 32'h0);
    expect_word("two -0 give +0", pool_flat(0, '{16'h8000, 16'h8000}, none), 32'h0);
    expect_word("lone infinity", pool_flat(0, '{16'h7F80, 16'h3F80}, none), 32'h7F80_0000);
    expect_word("opposite infinities", pool_flat(0, '{16'h7F80, 16'hFF80}, none), CanonNan);
    expect_word("overflow in a node", pool_flat(0, '{16'h7F7F, 16'h7F7F}, none), 32'h7F80_0000);
    expect_word("nan input", pool_flat(0, '{16'h3F80, 16'h7F81}, none), CanonNan);
    expect_word("weighted", pool_flat(1, '{16'h4040, 16'h4000}, '{16'h3F00, 16'hBF80}),
                32'hBF00_0000);
    expect_word("max signed zeros", pool_flat(2, '{16'h8000, 16'h0000}, none), 32'h0);
    expect_word("max negatives", pool_flat(2, '{16'hBF80, 16'hC000}, none), 32'hBF80_0000);
    expect_word("max nan", pool_flat(2, '{16'hBF80, 16'hFFC1, 16'h4000}, none), CanonNan);
    expect_word("max keeps -0", pool_flat(2, '{16'h8000}, none), 32'h8000_0000);
    expect_word("bf16 tie to even", model.format(1, 32'h3F80_8000), 32'h3F80);
    expect_word("bf16 nan", model.format(1, 32'hFFC0_0001), 32'h7FC0);
    expect_word("fp32 as is", model.format(0, 32'h3F80_8000), 32'h3F80_8000);

    // Check Q8 bag arithmetic on hand-computed cases
    $display("checking pool_bag_q8");
    expect_word("q8 folded-weight case gives the exact w*x",
                pool_flat_q8(1, '{8'd1}, '{32'h3F80_0001}, '{32'hBF80_0000}, '{16'h3F81}),
                32'h3401_0000);
    expect_word("q8 p_lo reaches the result",
                pool_flat_q8(1, '{8'd1, 8'd1}, '{32'h3F80_0001, 32'hBF81_0001}, '{32'h0, 32'h0},
                             '{16'h3F81, 16'h3F80}), 32'h3080_0000);
    expect_word("q8 fifth addition in a later row",
                pool_flat_q8(1, '{8'd1, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd1},
                             '{32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000,
                               32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000,
                               32'h3F80_0001}, '{9{32'h0}}, '{9{16'h3F81}}), 32'h4001_0001);
    expect_word("q8 sum mode takes x as it is",
                pool_flat_q8(0, '{8'd1, 8'd1}, '{32'h3F80_0001, 32'hBF81_0001}, '{32'h0, 32'h0},
                             '{16'h0, 16'h0}), 32'hBC00_0000);
    expect_word("q8 dequantized values cancel",
                pool_flat_q8(0, '{8'd200, 8'd200}, '{32'h3D4C_CCCD, 32'hBD4C_CCCD},
                             '{32'hC120_0000, 32'h4120_0000}, '{16'h0, 16'h0}), 32'h0);
    expect_word("q8 -0 rows in weighted mode give -0",
                pool_flat_q8(1, '{16{8'd1}}, '{16{32'h8000_0001}}, '{16{32'h8000_0000}},
                             '{16{16'h3E80}}), 32'h8000_0000);
    expect_word("q8 the same rows in sum mode",
                pool_flat_q8(0, '{16{8'd1}}, '{16{32'h8000_0001}}, '{16{32'h8000_0000}},
                             '{16{16'h3E80}}), 32'h8000_0010);
    expect_word("q8 exact -0 products give +0",
                pool_flat_q8(1, '{8{8'd0}}, '{8{32'hBF80_0000}}, '{8{32'h8000_0000}},
                             '{8{16'h3F80}}), 32'h0);
    expect_word("q8 -0 rows in sum mode give +0",
                pool_flat_q8(0, '{9{8'd0}}, '{9{32'hBF80_0000}}, '{9{32'h8000_0000}},
                             '{9{16'h0}}), 32'h0);
    expect_word("q8 max keeps -0",
                pool_flat_q8(2, '{8'd0}, '{32'hBF80_0000}, '{32'h8000_0000}, '{16'h0}),
                32'h8000_0000);
    expect_word("q8 inf scale times code 0",
                pool_flat_q8(0, '{8'd0, 8'd1}, '{32'h7F80_0000, 32'h3F80_0000}, '{32'h0, 32'h0},
                             '{16'h0, 16'h0}), CanonNan);
    expect_word("q8 -inf bias is a lone infinity",
                pool_flat_q8(1, '{8'd3, 8'd1}, '{32'h3F80_0000, 32'h3F80_0000},
                             '{32'hFF80_0000, 32'h0}, '{16'h3F81, 16'h3F81}), 32'hFF80_0000);
    expect_word("q8 x overflow",
                pool_flat_q8(0, '{8'd3, 8'd1}, '{32'h7E80_0000, 32'h3F80_0000},
                             '{32'h7F00_0000, 32'h0}, '{16'h0, 16'h0}), 32'h7F80_0000);
    expect_word("q8 w*x overflow",
                pool_flat_q8(1, '{8'd1, 8'd1}, '{32'h7F7F_FFFF, 32'h3F80_0000}, '{32'h0, 32'h0},
                             '{16'h4000, 16'h3F80}), 32'h7F80_0000);
    expect_word("q8 nan bias", pool_flat_q8(2, '{8'd1, 8'd1}, '{32'h3F80_0000, 32'h3F80_0000},
                                            '{32'h0, 32'hFFC0_0001}, '{16'h0, 16'h0}), CanonNan);
    expect_word("q8 max", pool_flat_q8(2, '{8'd4, 8'd3}, '{32'h3F80_0000, 32'h4000_0000},
                                       '{32'hC000_0000, 32'hC000_0000}, '{16'h0, 16'h0}),
                32'h4080_0000);
    q8_empty.delete();
    model.pool_bag_q8(1, 16, q8_empty, none, q8_result);
    expect_word("q8 empty bag", q8_result[15], 32'h0);

    // Check job rules on small jobs
    $display("checking eval_job");
    mem = new();
    errs = new();
    v = new();
    v.table_id = 3;
    v.gen = 1;
    v.valid = 1;
    v.base = 48'h20_0000;
    v.rows = 10;
    v.stride = 128;
    v.dim = 64;
    row_value = 0;
    for (int r = 0; r < 10; r++) begin
      for (int k = 0; k < 4; k++) begin
        beat_t beat;
        for (int e = 0; e < 16; e++) beat[e*16+:16] = 16'h3F80 + 16'(r << 7);
        mem.write_beat(v.base + r * 128 + k * 32, beat);
      end
    end

    x = run_job(mem, errs, v, 0, '{32'd7, 32'd9, 32'd9, 32'd10}, '{0, 1, 2}, 3);
    expect_word("good job status", x.status, 0);
    expect_word("good job first_bad_bag", x.first_bad_bag, 32'hFFFF_FFFF);
    expect_word("good job cookie", x.cookie, 32'hC0DE_0001);
    expect_word("bag 0 is 1+2", x.data[0][0], 32'h4040_0000);
    expect_word("bag 1 empty", x.data[1][5], 32'h0);
    expect_word("bag 2 is 4", x.data[2][63], 32'h4080_0000);
    expect_word("bag 0 reads row 1", x.bag_row_addr[0][1], v.base + 128);
    expect_word("bag 0 must read row 1", x.bag_row_req[0][1], 1);

    x = run_job(mem, errs, v, 0, '{32'd0, 32'd1, 32'd3}, '{0, 10, 2}, 3);
    expect_word("index range status", x.status, 32'h1);
    expect_word("index range first_bad_bag", x.first_bad_bag, 1);
    expect_word("poisoned bag", x.data[1][0], CanonNan);
    expect_word("poisoned bag reads are optional", x.bag_row_req[1][0], 0);
    expect_word("no read of the bad index", x.bag_row_addr[1].size(), 1);

    x = run_job(mem, errs, v, 0, '{32'd0, 32'd2, 32'd1, 32'd3}, '{0, 1, 2}, 3);
    expect_word("decreasing offset", x.status, 32'h4);
    expect_word("decreasing offset writes bag 0 only", {31'(x.written[1]), x.written[0]}, 1);

    x = run_job(mem, errs, v, 0, '{32'd0, 32'd2, 32'd4}, '{0, 1, 2, 3}, 3);
    expect_word("offset past index count", x.status, 32'h4);

    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4097}, '{0}, 5000);
    expect_word("long bag", x.status, 32'h2);
    expect_word("long bag poisoned", x.data[0][0], CanonNan);

    errs.add(KindMeta, 48'h2000, 48'h2020, 2'b10);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd0, 32'd2}, '{0, 1}, 2);
    expect_word("index read error", x.status, 32'h10);
    expect_word("empty bag before the error is written", x.written[0], 1);
    expect_word("bag in progress is discarded", x.written[1], 0);
    errs.clear();

    errs.add(KindRow, v.base + 128 + 64, v.base + 128 + 96, 2'b11);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd1, 32'd2}, '{0, 1}, 2);
    expect_word("row read error", x.status, 32'h8);
    expect_word("row read error poisons bag 1", x.data[1][0], CanonNan);
    expect_word("row read error first_bad_bag", x.first_bad_bag, 1);
    errs.clear();

    errs.add(KindDesc, 48'h420, 48'h440, 2'b10);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd1}, '{0}, 1);
    expect_word("descriptor read error", x.status, 32'h20);
    expect_word("descriptor read error cookie", x.cookie, 0);
    errs.clear();

    // Check metadata errors among the entries of bags of more than 4,096 rows
    for (int i = 0; i < 4120; i++) long_indices.push_back(0);
    errs.add(KindMeta, 48'h2000 + 4 * 2000, 48'h2000 + 4 * 2000 + 32, 2'b10);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4100}, long_indices, 4100, 48'h8000);
    expect_word("index error in a long bag", x.status, 32'h10);
    expect_word("long bag with an index error is discarded", x.written[0], 0);
    expect_word("discarded long bag is no bad bag", x.first_bad_bag, 32'hFFFF_FFFF);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd10, 32'd4110, 32'd4120}, long_indices, 4120,
                48'h8000);
    expect_word("index error in a long middle bag", x.status, 32'h10);
    expect_word("bags around a failed long bag", {x.written[2], x.written[1], x.written[0]}, 1);
    errs.clear();

    errs.add(KindMeta, 48'h2000 + 4 * 4104, 48'h2000 + 4 * 4104 + 32, 2'b11);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4100, 32'd4110}, long_indices, 4110, 48'h8000);
    expect_word("index error after a long bag", x.status, 32'h12);
    expect_word("long bag before the error is poisoned", x.first_bad_bag, 0);
    expect_word("bag after a long bag is discarded", {x.written[1], x.written[0]}, 1);
    errs.clear();

    errs.add(KindMeta, 48'h2000 + 4 * 4096, 48'h2000 + 4 * 4096 + 32, 2'b11);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4100, 32'd4110}, long_indices, 4110, 48'h8000);
    expect_word("failed beat that a long bag and the next share", x.status, 32'h10);
    expect_word("shared beat discards the long bag", {x.written[1], x.written[0]}, 0);
    errs.clear();

    errs.add(KindMeta, 48'h8000 + 2 * 2000, 48'h8000 + 2 * 2000 + 32, 2'b10);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4100}, long_indices, 4100, 48'h8000);
    expect_word("weights are not read in sum mode", x.status, 32'h2);
    expect_word("long bag in sum mode is poisoned", x.data[0][0], CanonNan);
    x = run_job(mem, errs, v, 1, '{32'd0, 32'd4100}, long_indices, 4100, 48'h8000);
    expect_word("weight error in a long weighted bag", x.status, 32'h10);
    expect_word("long weighted bag is discarded", x.written[0], 0);
    errs.clear();

    // Check failed metadata beats that no bag uses
    for (int i = 0; i < 32; i++) unused_indices.push_back(i % 10);
    errs.add(KindMeta, 48'h2000 + 4 * 8, 48'h2000 + 4 * 16, 2'b10);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd2, 32'd1}, unused_indices, 16);
    expect_word("failed beat past a decreasing offset", x.status, 32'h4);
    expect_word("bag before a decreasing offset", {31'(x.written[1]), x.written[0]}, 1);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4, 32'd20}, unused_indices, 16);
    expect_word("failed beat before an offset past the count", x.status, 32'h4);
    x = run_job(mem, errs, v, 2, '{32'd0, 32'd4, 32'd8}, unused_indices, 16);
    expect_word("failed beat past the last bag", x.status, 32'h0);
    expect_word("bags before an unused failed beat", {31'(x.written[1]), x.written[0]}, 3);
    expect_word("unused failed beat poisons nothing", x.first_bad_bag, 32'hFFFF_FFFF);
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd4, 32'd9}, unused_indices, 16);
    expect_word("failed beat holding the last entry", x.status, 32'h10);
    expect_word("last bag on a failed beat is discarded", {31'(x.written[1]), x.written[0]}, 1);
    errs.clear();
    errs.add(KindMeta, 48'h8000 + 2 * 16, 48'h8000 + 2 * 32, 2'b11);
    x = run_job(mem, errs, v, 1, '{32'd0, 32'd6, 32'd16}, unused_indices, 32, 48'h8000);
    expect_word("failed weight beat past the last bag", x.status, 32'h0);
    x = run_job(mem, errs, v, 1, '{32'd0, 32'd6, 32'd17}, unused_indices, 32, 48'h8000);
    expect_word("failed weight beat of the last row", x.status, 32'h10);
    errs.clear();

    // Check the drained status of a ring against doorbells
    ring = new();
    ring.write_ctrl(4'h1);
    ring.doorbell(3);
    ring.fetched_all();
    expect_word("ring fetches while enabled", 32'(ring.cons), 3);
    ring.write_ctrl(4'h5);
    expect_word("draining with jobs open", 32'(ring.status()), 32'h0);
    ring.doorbell(5);
    ring.fetched_all();
    expect_word("no fetch while draining", 32'(ring.cons), 3);
    ring.completed(3);
    expect_word("drained with a doorbell pending", 32'(ring.status()), 32'h3);
    expect_word("drain cause", 32'(ring.drain_cause), 1);
    ring.clear_cause();
    ring.doorbell(6);
    expect_word("doorbell after the drain keeps it", 32'(ring.status()), 32'h3);
    expect_word("doorbell after the drain raises no cause", 32'(ring.drain_cause), 0);
    ring.write_ctrl(4'h1);
    expect_word("drained clears with the drain bit", 32'(ring.status()), 32'h1);
    ring.fetched_all();
    ring.completed(6);
    expect_word("fetch resumes after the drain", 32'(ring.cons), 6);
    ring.write_ctrl(4'h9);
    expect_word("abort of an idle ring", {30'(ring.drain_cause), ring.status()}, 32'h7);

    // Check Q8 tables in memory, D = 80 (scale beside codes) and D = 64 (scale beat alone)
    $display("checking eval_job on Q8 tables");
    q = new();
    q.table_id = 4;
    q.gen = 1;
    q.valid = 1;
    q.fmt = TblQ8;
    q.base = 48'h30_0000;
    q.rows = 6;
    q.stride = 96;
    q.dim = 80;
    expect_word("q8 D = 80 reads 3 beats", q.read_beats(), 3);
    expect_word("q8 D = 80 least stride", q.min_stride(), 88);
    for (int r = 0; r < 6; r++) begin
      logic [31:0] minus_r[6] = '{32'h0, 32'hBF80_0000, 32'hC000_0000, 32'hC040_0000,
                                  32'hC080_0000, 32'hC0A0_0000};
      codes.delete();
      for (int e = 0; e < 80; e++) codes.push_back(8'(e + r));
      write_q8_row(mem, q.base + r * 96, 80, codes, 32'h3F00_0000, minus_r[r]);
    end
    x = run_job(mem, errs, q, 0, '{32'd0, 32'd2, 32'd3}, '{0, 1, 5}, 3);
    expect_word("q8 job status", x.status, 0);
    expect_word("q8 bag 0 element 0", x.data[0][0], 32'hBF00_0000);
    expect_word("q8 bag 0 element 70", x.data[0][70], 32'h428B_0000);
    expect_word("q8 bag 0 element 79", x.data[0][79], 32'h429D_0000);
    expect_word("q8 bag 1 element 1", x.data[1][1], 32'hC000_0000);
    expect_word("q8 bag 0 reads row 1", x.bag_row_addr[0][1], q.base + 96);
    x = run_job(mem, errs, q, 2, '{32'd0, 32'd3}, '{0, 5, 2}, 3);
    expect_word("q8 max job", x.data[0][79], 32'h421E_0000);
    expect_word("q8 max job element 0", x.data[0][0], 32'h0);

    // Poison on an error in a row's scale beat
    errs.add(KindRow, q.base + 96 + 64, q.base + 96 + 96, 2'b10);
    x = run_job(mem, errs, q, 0, '{32'd0, 32'd1, 32'd2}, '{0, 1}, 2);
    expect_word("q8 scale beat error", x.status, 32'h8);
    expect_word("q8 scale beat error poisons", x.data[1][0], CanonNan);
    expect_word("q8 scale beat error first_bad_bag", x.first_bad_bag, 1);
    errs.clear();

    q.dim = 64;
    q.stride = 128;
    q.base = 48'h40_0000;
    expect_word("q8 D = 64 reads 3 beats", q.read_beats(), 3);
    for (int r = 0; r < 3; r++) begin
      codes.delete();
      for (int e = 0; e < 64; e++) codes.push_back(8'd1);
      write_q8_row(mem, q.base + r * 128, 64, codes, 32'h3F80_0001, 32'hBF80_0000);
    end
    x = run_job(mem, errs, q, 1, '{32'd0, 32'd1}, '{2}, 1, 48'h3000, 16'h3F81);
    expect_word("q8 folded-weight case from memory", x.data[0][63], 32'h3401_0000);
    expect_word("q8 folded-weight case element 0", x.data[0][0], 32'h3401_0000);

    // An error past the row's three beats is not read
    errs.add(KindRow, q.base + 128 + 96, q.base + 256, 2'b10);
    x = run_job(mem, errs, q, 1, '{32'd0, 32'd1}, '{1}, 1, 48'h3000, 16'h3F81);
    expect_word("q8 error past the row read", x.status, 0);
    errs.clear();
    errs.add(KindRow, q.base + 128 + 64, q.base + 128 + 96, 2'b11);
    x = run_job(mem, errs, q, 1, '{32'd0, 32'd1}, '{1}, 1, 48'h3000, 16'h3F81);
    expect_word("q8 error in the scale beat alone", x.status, 32'h8);
    errs.clear();

    // Build S callers leave the format at bf16
    expect_word("new version is bf16", v.fmt, TblBf16);
    expect_word("bf16 D = 64 reads 4 beats", v.read_beats(), 4);

    v.valid = 0;
    x = run_job(mem, errs, v, 0, '{32'd0, 32'd1}, '{0}, 1);
    expect_word("invalid table", x.status, 32'h100);
    v.valid = 1;
    x = run_job(mem, errs, v, 3, '{32'd0, 32'd1}, '{0}, 1);
    expect_word("invalid mode", x.status, 32'h200);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
