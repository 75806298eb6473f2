// Read order check on hand-made streams

module tb_ion_read_order;

  import ion_pkg::*;
  import ion_ref_pkg::*;
  import ion_tb_pkg::*;

  logic clk;
  ion_sys_if sys (.clk(clk));

  localparam addr_t DescBase = 48'h0A00_0001_0000;
  localparam int TableId = 3;

  ion_mem mem;
  ion_scoreboard sb;
  ion_version versions[3];
  ion_region regions[3];
  int passed;
  int failed;
  int unsigned want_reads[$];

  function automatic void expect_true(bit ok, string msg);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", msg);
    end
  endfunction

  typedef int unsigned bag_rows_t[2][3];

  // Expected outcome of a two-bag job of three rows each under one version; bags from reached on
  // are left at decreasing offsets, and failed_bag, if below 2, has a failed row read
  function automatic ion_job_expect make_expect(ion_version v, bag_rows_t indices,
                                                int unsigned reached, int unsigned failed_bag);
    ion_job_expect x;
    x = new();
    x.version = v;
    x.admitted_bags = 1;
    x.status = 0;
    x.written = new[2];
    x.bag_cond = new[2];
    x.bag_index = new[2];
    x.bag_row_addr = new[2];
    x.bag_row_req = new[2];
    for (int b = 0; b < 2; b++) begin
      x.written[b] = b < reached;
      x.bag_cond[b] = 0;
      if (b >= reached) begin
        x.status[StBadOffsets] = 1;
        continue;
      end
      if (b == failed_bag) x.bag_cond[b][StRowReadErr] = 1;
      x.bag_index[b] = new[3];
      for (int i = 0; i < 3; i++) begin
        x.bag_index[b][i] = indices[b][i];
        if (indices[b][i] >= v.rows) x.bag_cond[b][StIndexRange] = 1;
        else x.add_read(b, v.base + addr_t'(indices[b][i]) * v.stride, 1);
      end
      x.status |= x.bag_cond[b];
    end
    return x;
  endfunction

  // One job on ring 0 at index j with the given rows, its record written, not yet fetched; its
  // candidates are gen 1 and gen 2, chosen and also allowed name them (0 for none)
  function automatic ion_job_rec make_job_rows(int unsigned j, bag_rows_t indices, int chosen,
                                               int also, bit aborted, int unsigned written_bags,
                                               int unsigned reached = 2,
                                               int unsigned failed_bag = 2);
    ion_job_rec rec;
    rec = new();
    rec.ring = 0;
    rec.index = j;
    rec.done = 0;
    for (int k = 1; k < 3; k++) rec.cand.push_back(make_expect(versions[k], indices, reached,
                                                                failed_bag));
    rec.chosen = rec.cand[chosen - 1];
    if (also > 0) rec.also.push_back(rec.cand[also - 1]);
    rec.record[0] = rec.chosen.status;
    rec.record[0][StAborted] = aborted;
    for (int unsigned b = 0; b < written_bags; b++) rec.out_beats[{b, 8'd0}] = '0;
    sb.by_ring[0][j] = rec;
    return rec;
  endfunction

  // The same job with the rows 7, 2, 9 and 4, 4, 60
  function automatic ion_job_rec make_job(int unsigned j, int chosen, int also, bit aborted,
                                          int unsigned written_bags);
    return make_job_rows(j, '{'{7, 2, 9}, '{4, 4, 60}}, chosen, also, aborted, written_bags);
  endfunction

  // One job on ring 0 at index j under gen 1 whose metadata read failed at entry cut of bag
  // stop_bag, so that bag is discarded and its rows ahead of the entry are optional
  function automatic ion_job_rec make_meta_job(int unsigned j, int unsigned stop_bag,
                                               int unsigned cut);
    ion_job_rec rec;
    ion_job_expect x;
    int unsigned indices[2][3];
    indices = '{'{11, 12, 13}, '{14, 15, 60}};
    x = new();
    x.version = versions[1];
    x.admitted_bags = 1;
    x.status = 0;
    x.status[StMetaReadErr] = 1;
    x.written = new[2];
    x.bag_index = new[2];
    x.bag_row_addr = new[2];
    x.bag_row_req = new[2];
    for (int unsigned b = 0; b <= stop_bag; b++) begin
      x.written[b] = b < stop_bag;
      x.bag_index[b] = new[3];
      for (int unsigned i = 0; i < 3; i++) begin
        x.bag_index[b][i] = indices[b][i];
        if (b == stop_bag && i >= cut) continue;
        x.add_read(b, versions[1].base + addr_t'(indices[b][i]) * versions[1].stride,
                   b < stop_bag);
      end
    end
    rec = new();
    rec.ring = 0;
    rec.index = j;
    rec.done = 0;
    rec.cand.push_back(x);
    rec.chosen = x;
    rec.record[0] = x.status;
    for (int unsigned b = 0; b < stop_bag; b++) rec.out_beats[{b, 8'd0}] = '0;
    sb.by_ring[0][j] = rec;
    return rec;
  endfunction

  // Fetch of the descriptors of indices first to first + count - 1
  function automatic void fetch(int unsigned first, int unsigned count);
    ion_read rd;
    rd = new();
    rd.kind = KindDesc;
    rd.addr = DescBase + first * 64;
    rd.len = 2 * count - 1;
    sb.order.note_desc(sb, rd);
  endfunction

  // Row read of some beats of one row of version g
  function automatic void row(int g, int unsigned index, int unsigned beat = 0,
                               int unsigned beats = 4);
    ion_read rd;
    rd = new();
    rd.kind = KindRow;
    rd.addr = versions[g].base + addr_t'(index) * versions[g].stride + beat * 32;
    rd.len = beats - 1;
    sb.order.note_row(sb, rd, regions[g]);
  endfunction

  // Whole row of version g, in two reads where it crosses a 4 KB page
  function automatic void read_row(int g, int unsigned index);
    addr_t a;
    int unsigned first;
    a = versions[g].base + addr_t'(index) * versions[g].stride;
    first = (a[11:0] + 128 > 4096) ? (4096 - a[11:0]) / 32 : 4;
    row(g, index, 0, first);
    if (first != 4) row(g, index, first, 4 - first);
  endfunction

  // Row reads of consecutive indices first to last of version g
  function automatic void row_run(int g, int unsigned first, int unsigned last);
    for (int unsigned index = first; index <= last; index++) begin
      read_row(g, index);
    end
  endfunction

  // Row reads of the listed indices of version g
  function automatic void row_list(int g, int unsigned indices[$]);
    foreach (indices[i]) read_row(g, indices[i]);
  endfunction

  // Every row of the job under version g, bag by bag, leaving out the last skip rows
  function automatic void job_rows(int g, int unsigned skip = 0);
    int unsigned rows[$];
    rows = '{7, 2, 9, 4, 4, 60};
    if (versions[g].rows <= 60) void'(rows.pop_back());
    repeat (skip) void'(rows.pop_back());
    foreach (rows[i]) read_row(g, rows[i]);
  endfunction

  // Run the check and compare its failures with the expected count, and where want_reads is
  // given, the row reads that it placed in each job
  function automatic void run_case(string name, int unsigned want);
    int errors_before;
    errors_before = ion_log::errors;
    ion_log::expected_failures = want == 0 ? 0 : want + 1;
    sb.order.check();
    expect_true(sb.order.failures == want && ion_log::expected_failures == 0 &&
                ion_log::errors == errors_before, $sformatf(
                "%s: %0d failures, expected %0d", name, sb.order.failures, want));
    $display("case %s: %0d failures, expected %0d", name, sb.order.failures, want);
    if (want_reads.size() != 0) begin
      string got;
      got = "";
      foreach (sb.order.job_reads[k]) got = {got, $sformatf(" %0d", sb.order.job_reads[k])};
      expect_true(sb.order.job_reads == want_reads, $sformatf(
                  "%s: row reads placed per job%s, expected %p", name, got, want_reads));
      $display("case %s: row reads placed per job%s", name, got);
    end
    want_reads.delete();
    ion_log::expected_failures = 0;
    sb.order.reset_state();
  endfunction

  initial begin
    clk = 0;
    sys.cycle = 0;
    passed = 0;
    failed = 0;
    mem = new();
    sb = new(sys, mem);
    sb.set_ring(0, DescBase, 8, DescBase + 48'h1000);

    // Two versions of one table, gen 2 with fewer rows, so index 60 is out of its range
    for (int g = 1; g < 3; g++) begin
      versions[g] = new();
      versions[g].table_id = TableId;
      versions[g].gen = g;
      versions[g].valid = 1;
      versions[g].dim = 64;
      versions[g].rows = g == 1 ? 100 : 50;
      versions[g].stride = 128;
      versions[g].base = 48'h0A00_0100_0000 * g + 48'h0FC0;
      sb.versions[TableId][g] = versions[g];
      regions[g] = new();
      regions[g].table_id = TableId;
      regions[g].gen = g;
      regions[g].lo = versions[g].base;
      regions[g].hi = versions[g].base + versions[g].rows * 128;
    end

    // Legal streams
    $display("checking legal streams");
    void'(make_job(0, 1, 0, 0, 2));
    void'(make_job(1, 2, 1, 0, 2));
    fetch(0, 2);
    job_rows(1);
    job_rows(2);
    run_case("two jobs, the second on the other allowed version", 0);

    void'(make_job_rows(0, '{'{7, 32, 9}, '{4, 4, 60}}, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 32, 0, 2);
    row(1, 32, 2, 2);
    row_list(1, '{9, 4, 4, 60});
    run_case("a row split at a 4 KB page", 0);

    void'(make_job(0, 1, 0, 1, 1));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    job_rows(1, 2);
    job_rows(1);
    run_case("a job cut by an abort in its unwritten bag", 0);

    // Check jobs stopped by a failed index beat at entry 2 of bag 1, or of bag 0
    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 13);
    run_case("a failed index beat, no row of the discarded bag read", 0);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 14);
    run_case("a failed index beat, the discarded bag read in part", 0);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 15);
    run_case("a failed index beat, every row ahead of the failed entry read", 0);

    void'(make_meta_job(0, 0, 2));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    job_rows(1);
    run_case("a failed index beat in bag 0, no row read, then the next job", 0);

    void'(make_meta_job(0, 0, 2));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    row(1, 11);
    job_rows(1);
    run_case("a failed index beat in bag 0, one row read, then the next job", 0);

    // Check poisoned bags under gen 2, where index 60 is past the row count
    void'(make_job_rows(0, '{'{7, 60, 9}, '{4, 4, 2}}, 2, 0, 0, 2));
    fetch(0, 1);
    row_list(2, '{7, 9, 4, 4, 2});
    want_reads = '{5};
    run_case("a poisoned bag read in full", 0);

    void'(make_job_rows(0, '{'{7, 2, 9}, '{4, 4, 2}}, 2, 0, 0, 2, 2, 0));
    fetch(0, 1);
    row_list(2, '{7, 2, 9, 4, 4, 2});
    want_reads = '{6};
    run_case("a bag with a failed row read, read in full", 0);

    void'(make_job_rows(0, '{'{7, 60, 9}, '{4, 4, 2}}, 2, 0, 0, 2));
    void'(make_job_rows(1, '{'{9, 5, 6}, '{8, 10, 12}}, 2, 0, 0, 2));
    fetch(0, 2);
    row_list(2, '{7, 9, 4, 4, 2});
    row_list(2, '{9, 5, 6, 8, 10, 12});
    want_reads = '{5, 6};
    run_case("a poisoned bag read in full, then a job that begins with its last row", 0);

    // Place the first row of a next job that a job before it left unread
    void'(make_job(0, 1, 0, 1, 1));
    void'(make_job_rows(1, '{'{4, 5, 6}, '{8, 10, 12}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 9});
    row_list(1, '{4, 5, 6, 8, 10, 12});
    want_reads = '{3, 6};
    run_case("an abort ahead of a row, then a job that begins with that row", 0);

    void'(make_job(0, 1, 0, 1, 1));
    void'(make_job_rows(1, '{'{4, 5, 6}, '{8, 10, 12}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 9, 4});
    row_list(1, '{4, 5, 6, 8, 10, 12});
    want_reads = '{4, 6};
    run_case("an abort after a row, then a job that begins with that row", 0);

    void'(make_job(0, 1, 0, 1, 1));
    void'(make_job_rows(1, '{'{4, 4, 6}, '{8, 10, 12}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 9, 4, 4});
    row_list(1, '{4, 4, 6, 8, 10, 12});
    want_reads = '{5, 6};
    run_case("an abort after two rows, then a job that begins with the same two", 0);

    void'(make_meta_job(0, 1, 2));
    void'(make_job_rows(1, '{'{14, 15, 16}, '{17, 18, 19}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_run(1, 11, 13);
    row_run(1, 14, 19);
    want_reads = '{3, 6};
    run_case("a failed index beat ahead of a row, then a job that begins with that row", 0);

    void'(make_meta_job(0, 1, 2));
    void'(make_job_rows(1, '{'{14, 15, 16}, '{17, 18, 19}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_run(1, 11, 14);
    row_run(1, 14, 19);
    want_reads = '{4, 6};
    run_case("a failed index beat after a row, then a job that begins with that row", 0);

    void'(make_job_rows(0, '{'{7, 2, 9}, '{4, 4, 60}}, 1, 0, 0, 1, 1));
    void'(make_job_rows(1, '{'{4, 5, 6}, '{8, 10, 12}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 9});
    row_list(1, '{4, 5, 6, 8, 10, 12});
    want_reads = '{3, 6};
    run_case("decreasing offsets ahead of a bag, then a job that begins with its first row", 0);

    // Faulty streams
    $display("checking faulty streams");
    void'(make_job(0, 1, 2, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(2, 2);
    row_list(1, '{9, 4, 4, 60});
    run_case("one row of a bag from the other version", 1);

    void'(make_job(0, 1, 2, 0, 2));
    fetch(0, 1);
    row_list(1, '{7, 2, 9});
    row_list(2, '{4, 4});
    run_case("the second bag of a job from the other version", 1);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    job_rows(2);
    run_case("a version that the outcome does not allow", 1);

    void'(make_job(0, 1, 0, 0, 2));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    job_rows(1, 1);
    job_rows(1);
    read_row(1, 60);
    run_case("the last row of one job after the next job", 2);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    row_list(1, '{7, 9, 2, 4, 4, 60});
    run_case("two rows of a bag out of order", 2);

    void'(make_job(0, 1, 0, 1, 2));
    fetch(0, 1);
    job_rows(1, 2);
    run_case("an aborted job that left a written bag unread", 1);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 2, 0, 2);
    row_list(1, '{9, 4, 4, 60});
    run_case("a row read only in part", 1);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 2, 0, 2);
    row(1, 2, 2, 2);
    row_list(1, '{9, 4, 4, 60});
    run_case("a row read in two parts inside one page", 2);

    void'(make_job_rows(0, '{'{7, 32, 9}, '{4, 4, 60}}, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 32);
    row_list(1, '{9, 4, 4, 60});
    run_case("a row across a 4 KB page read in one burst", 1);

    void'(make_job(0, 2, 0, 0, 2));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    job_rows(2);
    job_rows(1);
    run_case("a later admission on an older version", 1);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    job_rows(1);
    read_row(1, 11);
    run_case("a read after every job has ended", 1);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 15);
    read_row(1, 60);
    run_case("a failed index beat, the failed entry read", 1);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 13);
    read_row(1, 15);
    run_case("a failed index beat, a row of the discarded bag read after one left", 1);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_list(1, '{11, 13, 14});
    run_case("a failed index beat, a row of a written bag left", 1);

    void'(make_meta_job(0, 0, 2));
    fetch(0, 1);
    read_row(1, 12);
    run_case("a failed index beat in bag 0, its second row read alone", 1);

    // Check rows left out after an index past the row count or a failed row read
    void'(make_job_rows(0, '{'{7, 60, 9}, '{4, 4, 2}}, 2, 0, 0, 2));
    fetch(0, 1);
    row_list(2, '{7, 4, 4, 2});
    run_case("a poisoned bag whose later rows are skipped", 1);

    void'(make_job_rows(0, '{'{7, 2, 9}, '{4, 60, 2}}, 2, 0, 0, 2));
    fetch(0, 1);
    row_list(2, '{7, 2, 9, 4});
    run_case("a poisoned last bag whose later rows are skipped", 1);

    void'(make_job_rows(0, '{'{7, 60, 9}, '{4, 4, 2}}, 2, 0, 0, 2));
    void'(make_job_rows(1, '{'{9, 5, 6}, '{8, 10, 12}}, 2, 0, 0, 2));
    fetch(0, 2);
    row_list(2, '{7, 4, 4, 2});
    row_list(2, '{9, 5, 6, 8, 10, 12});
    run_case("a poisoned bag whose later rows are skipped, then a job that begins with one", 1);

    void'(make_job_rows(0, '{'{7, 2, 9}, '{4, 4, 2}}, 2, 0, 0, 2, 2, 0));
    fetch(0, 1);
    row_list(2, '{7, 4, 4, 2});
    run_case("a bag with a failed row read whose later rows are skipped", 1);

    // Check reads placed in the wrong job
    void'(make_job(0, 1, 0, 0, 2));
    void'(make_job_rows(1, '{'{11, 12, 13}, '{14, 15, 16}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 11, 9, 4, 4, 60});
    row_list(1, '{12, 13, 14, 15, 16});
    run_case("a row of the next job read inside the current one", 2);

    void'(make_job(0, 1, 0, 1, 1));
    void'(make_job_rows(1, '{'{11, 12, 13}, '{14, 15, 16}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 9, 11, 12, 13, 4, 14, 15, 16});
    run_case("a row of an aborted job read after the next job began", 1);

    void'(make_job(0, 1, 0, 0, 2));
    void'(make_job_rows(1, '{'{4, 5, 6}, '{8, 10, 12}}, 1, 0, 0, 2));
    fetch(0, 2);
    row_list(1, '{7, 2, 9, 4, 5, 6, 8, 10, 12});
    row_list(1, '{4, 60});
    run_case("a job that ends ahead of its rows, which the next job begins with", 3);

    expect_true(ion_log::errors == 0, "a case flagged more failures than it expects");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
