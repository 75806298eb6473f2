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

  function automatic void expect_true(bit ok, string msg);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", msg);
    end
  endfunction

  // Expected outcome of a two-bag job of three rows each under one version
  function automatic ion_job_expect make_expect(ion_version v, int unsigned indices[2][3]);
    ion_job_expect x;
    x = new();
    x.version = v;
    x.admitted_bags = 1;
    x.status = 0;
    x.written = new[2];
    x.bag_index = new[2];
    x.bag_row_addr = new[2];
    x.bag_row_req = new[2];
    for (int b = 0; b < 2; b++) begin
      x.written[b] = 1;
      x.bag_index[b] = new[3];
      for (int i = 0; i < 3; i++) begin
        x.bag_index[b][i] = indices[b][i];
        if (indices[b][i] < v.rows) x.add_read(b, v.base + addr_t'(indices[b][i]) * v.stride, 1);
      end
    end
    return x;
  endfunction

  // One job on ring 0 at index j, its record written, not yet fetched
  function automatic ion_job_rec make_job(int unsigned j, int chosen, int also, bit aborted,
                                          int unsigned written_bags);
    ion_job_rec rec;
    int unsigned indices[2][3];
    indices = '{'{7, 2, 9}, '{4, 4, 60}};
    rec = new();
    rec.ring = 0;
    rec.index = j;
    rec.done = 0;
    for (int k = 1; k < 3; k++) rec.cand.push_back(make_expect(versions[k], indices));
    rec.chosen = rec.cand[chosen - 1];
    if (also > 0) rec.also.push_back(rec.cand[also - 1]);
    rec.record[0] = 0;
    rec.record[0][StAborted] = aborted;
    for (int unsigned b = 0; b < written_bags; b++) rec.out_beats[{b, 8'd0}] = '0;
    sb.by_ring[0][j] = rec;
    return rec;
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
  function automatic void row(int g, int unsigned index, int unsigned beat = 0, int unsigned beats = 4);
    ion_read rd;
    rd = new();
    rd.kind = KindRow;
    rd.addr = versions[g].base + addr_t'(index) * versions[g].stride + beat * 32;
    rd.len = beats - 1;
    sb.order.note_row(sb, rd, regions[g]);
  endfunction

  // Row reads of consecutive indices first to last of version g
  function automatic void row_run(int g, int unsigned first, int unsigned last);
    for (int unsigned index = first; index <= last; index++) begin
      row(g, index);
    end
  endfunction

  // Every row of the job under version g, bag by bag, leaving out the last skip rows
  function automatic void job_rows(int g, int unsigned skip = 0);
    int unsigned rows[$];
    rows = '{7, 2, 9, 4, 4, 60};
    if (versions[g].rows <= 60) void'(rows.pop_back());
    repeat (skip) void'(rows.pop_back());
    foreach (rows[i]) row(g, rows[i]);
  endfunction

  // Run the check and compare its failures with the expected count
  function automatic void run_case(string name, int unsigned want);
    int errors_before;
    errors_before = ion_log::errors;
    ion_log::expected_failures = want == 0 ? 0 : want + 1;
    sb.order.check();
    expect_true(sb.order.failures == want && ion_log::expected_failures == 0 &&
                ion_log::errors == errors_before, $sformatf(
                "%s: %0d failures, expected %0d", name, sb.order.failures, want));
    $display("case %s: %0d failures, expected %0d", name, sb.order.failures, want);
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

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 2, 0, 2);
    row(1, 2, 2, 2);
    row(1, 9);
    row(1, 4);
    row(1, 4);
    row(1, 60);
    run_case("a row read in two parts", 0);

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

    // Faulty streams
    $display("checking faulty streams");
    void'(make_job(0, 1, 2, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(2, 2);
    row(1, 9);
    row(1, 4);
    row(1, 4);
    row(1, 60);
    run_case("one row of a bag from the other version", 1);

    void'(make_job(0, 1, 2, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 2);
    row(1, 9);
    row(2, 4);
    row(2, 4);
    run_case("the second bag of a job from the other version", 2);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    job_rows(2);
    run_case("a version that the outcome does not allow", 1);

    void'(make_job(0, 1, 0, 0, 2));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    job_rows(1, 1);
    job_rows(1);
    row(1, 60);
    run_case("the last row of one job after the next job", 3);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 9);
    row(1, 2);
    row(1, 4);
    row(1, 4);
    row(1, 60);
    run_case("two rows of a bag out of order", 2);

    void'(make_job(0, 1, 0, 1, 2));
    fetch(0, 1);
    job_rows(1, 2);
    run_case("an aborted job that left a written bag unread", 1);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    row(1, 7);
    row(1, 2, 0, 2);
    row(1, 9);
    row(1, 4);
    row(1, 4);
    row(1, 60);
    run_case("a row read only in part", 1);

    void'(make_job(0, 2, 0, 0, 2));
    void'(make_job(1, 1, 0, 0, 2));
    fetch(0, 2);
    job_rows(2);
    job_rows(1);
    run_case("a later admission on an older version", 1);

    void'(make_job(0, 1, 0, 0, 2));
    fetch(0, 1);
    job_rows(1);
    row(1, 11);
    run_case("a read after every job has ended", 1);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 15);
    row(1, 60);
    run_case("a failed index beat, the failed entry read", 1);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row_run(1, 11, 13);
    row(1, 15);
    run_case("a failed index beat, a row of the discarded bag read after one left", 1);

    void'(make_meta_job(0, 1, 2));
    fetch(0, 1);
    row(1, 11);
    row(1, 13);
    row(1, 14);
    run_case("a failed index beat, a row of a written bag left", 1);

    void'(make_meta_job(0, 0, 2));
    fetch(0, 1);
    row(1, 12);
    run_case("a failed index beat in bag 0, its second row read alone", 1);

    expect_true(ion_log::errors == 0, "a case flagged more failures than it expects");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
