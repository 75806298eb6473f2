// PQ scoreboard checks on legal and faulty traffic, with no design

module tb_ion_pq_sb;

  import ion_ref_pkg::*;
  import ion_tb_pkg::*;
  import ion_pq_ref_pkg::*;
  import ion_pq_tb_pkg::*;
  import ion_pq_env_pkg::*;

  // Faults planted in the traffic of one job
  typedef enum int {
    FaultNone,
    FaultSkipBeat,
    FaultRepeatBeat,
    FaultDataId,
    FaultLongBurst,
    FaultPageCross,
    FaultResultBit,
    FaultPastLast,
    FaultRecordCount,
    FaultRecordCookie,
    FaultEarlyCompletion,
    FaultReadInFlight,
    FaultStrayIdRead,
    FaultMissingIdRead,
    FaultStrayWrite,
    FaultDescPastProd,
    FaultCplOrder,
    FaultIdReadId
  } fault_e;

  logic clk;
  ion_sys_if sys (.clk(clk));
  ion_mem_if mem_if (
    .clk(clk),
    .rst_n(sys.rst_n)
  );
  ion_reg_if reg_if (
    .clk(clk),
    .rst_n(sys.rst_n)
  );

  ion_pq_env env;
  ion_pq_scoreboard sb;
  int unsigned next_index;
  int unsigned data_id;
  int unsigned id_read_id;
  int failures;

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // Issue one read through the memory model's address step and return all its beats
  task automatic read(ion_pq_traffic_e traffic, int unsigned id, addr_t addr, int unsigned beats,
                      bit answer = 1);
    ion_pkg::ion_axi_ax_t ax;
    ion_pq_read rd;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = beats - 1;
    ax.size = 3'd5;
    ax.burst = 2'b01;
    env.axi.accept_ar(ax);
    void'($cast(rd, env.axi.pending[id].pop_back()));
    @(posedge clk);
    if (!answer) return;
    for (int unsigned b = 0; b < beats; b++) begin
      sb.note_r(rd, b, 2'b00);
      @(posedge clk);
    end
  endtask

  // Read a stream of beats in bursts of up to 16 that stay within a page
  task automatic read_range(ion_pq_traffic_e traffic, addr_t addr, int unsigned beats,
                            fault_e fault, ref bit planted);
    addr_t a;
    int unsigned left;
    a = addr;
    left = beats;
    while (left != 0) begin
      int unsigned n;
      int unsigned id;
      n = (left < 16) ? left : 16;
      if ((a & 12'hFFF) + n * 32 > 4096) n = (4096 - (a & 12'hFFF)) / 32;
      if (traffic == PqData) begin
        id = data_id;
        data_id = (data_id + 1) % 8;
        if (!planted && fault == FaultDataId) begin
          id = (id + 3) % 8;
          planted = 1;
        end
        if (!planted && fault == FaultSkipBeat && n > 1) begin
          read(traffic, id, a + 32, n - 1);
          planted = 1;
        end else if (!planted && fault == FaultRepeatBeat) begin
          read(traffic, id, a, n);
          read(traffic, (id + 1) % 8, a, n);
          data_id = (data_id + 1) % 8;
          planted = 1;
        end else if (!planted && fault == FaultLongBurst && n == 16 && left > 16) begin
          read(traffic, id, a, 17);
          a += 32;
          left--;
          planted = 1;
        end else if (!planted && fault == FaultPageCross && ((a + n * 32) & 12'hFFF) == 0 &&
                     left > n) begin
          read(traffic, id, a, n + 1);
          a += 32;
          left--;
          planted = 1;
        end else begin
          read(traffic, id, a, n);
        end
      end else begin
        read(traffic, 9, a, n);
      end
      a += n * 32;
      left -= n;
    end
  endtask

  // Write one burst through the memory model's address and data steps
  task automatic write(addr_t addr, beat_t data[$], logic [31:0] strb[$]);
    ion_pkg::ion_axi_ax_t ax;
    ax = '0;
    ax.addr = addr;
    ax.len = data.size() - 1;
    ax.size = 3'd5;
    ax.burst = 2'b01;
    env.axi.accept_aw(ax);
    foreach (data[k]) begin
      ion_pkg::ion_axi_w_t w;
      w.data = data[k];
      w.strb = strb[k];
      w.last = k == data.size() - 1;
      env.axi.accept_w(w);
    end
    env.axi.match_writes();
    void'(env.axi.b_q.pop_back());
    @(posedge clk);
  endtask

  // Reads of one job from its fetch on
  task automatic job_reads(ion_pq_job_rec rec, fault_e fault, bit fetch);
    bit planted;
    planted = 0;
    if (fetch) read(PqDesc, 8, sb.ring_base + addr_t'(rec.index % sb.ring_size) * PqDescBytes, 2);
    foreach (rec.seg_lo[i]) read_range(PqSeg, rec.seg_lo[i], rec.seg_len[i], fault, planted);
    foreach (rec.data_lo[i]) begin
      if (i == rec.data_lo.size() - 1 && fault == FaultReadInFlight) begin
        read(PqData, data_id, rec.data_lo[i], rec.data_len[i], 0);
        data_id = (data_id + 1) % 8;
      end else begin
        read_range(PqData, rec.data_lo[i], rec.data_len[i], fault, planted);
      end
    end

    // Identifier reads, one per result with an identifier array
    planted = 0;
    foreach (rec.id_need[a]) begin
      for (int unsigned n = 0; n < rec.id_need[a]; n++) begin
        if (fault == FaultMissingIdRead && !planted) begin
          planted = 1;
          continue;
        end
        read(PqIdRead, (fault == FaultIdReadId) ? 10 : 10 + id_read_id, a, 1);
        id_read_id = (id_read_id + 1) % 6;
      end
    end
    if (fault == FaultStrayIdRead) read(PqIdRead, 10 + id_read_id, rec.result_addr, 1);
  endtask

  // Result writes of one job, strobes on the written bytes only, and their responses
  task automatic job_results(ion_pq_job_rec rec, fault_e fault, output int unsigned open);
    beat_t data[$];
    logic [31:0] strb[$];
    for (int unsigned b = 0; b < (rec.exp_count * 8 + 31) / 32; b++) begin
      beat_t beat;
      logic [31:0] s;
      beat = '0;
      s = '0;
      for (int unsigned e = 0; e < 4; e++) begin
        int unsigned j;
        j = b * 4 + e;
        if (j < rec.exp_count || (fault == FaultPastLast && j == rec.exp_count)) begin
          beat[e*64+:64] = (j < rec.exp_count) ? rec.expected_result(j) : 64'h0;
          s[e*8+:8] = 8'hFF;
        end
      end
      if (fault == FaultResultBit && b == 0) beat[0] = ~beat[0];
      data.push_back(beat);
      strb.push_back(s);
    end
    open = 0;
    if (data.size() != 0) begin
      write(rec.result_addr, data, strb);
      open++;
    end
    if (fault == FaultStrayWrite) begin
      data = '{'0};
      strb = '{32'hFFFF_FFFF};
      write(rec.result_addr + 48'h10_0000, data, strb);
      open++;
    end
    if (fault != FaultEarlyCompletion) begin
      for (int unsigned i = 0; i < open; i++) begin
        sb.note_b(2'b00);
        @(posedge clk);
      end
      open = 0;
    end
  endtask

  // Completion record of one job
  task automatic job_completion(ion_pq_job_rec rec, fault_e fault, int unsigned open);
    beat_t record;
    beat_t data[$];
    logic [31:0] strb[$];
    record = '0;
    record[31:0] = (fault == FaultRecordCookie) ? ~rec.cookie : rec.cookie;
    record[63:32] = rec.exp_status;
    record[95:64] = (fault == FaultRecordCount) ? rec.exp_count + 1 : rec.exp_count;
    record[127:96] = rec.index;
    data = '{record};
    strb = '{32'hFFFF_FFFF};
    write(sb.cpl_base + addr_t'(rec.index % sb.ring_size) * PqCplBytes, data, strb);
    for (int unsigned i = 0; i < open; i++) sb.note_b(2'b00);
    sb.note_b(2'b00);
    @(posedge clk);
  endtask

  task automatic run_job(ion_pq_job_rec rec, fault_e fault);
    int unsigned open;
    job_reads(rec, fault, fault != FaultDescPastProd);
    job_results(rec, fault, open);
    job_completion(rec, fault, open);
  endtask

  // Run one job with a fault and count what the scoreboard flagged
  task automatic scenario(fault_e fault, bit expect_flag);
    ion_pq_job_cfg cfg;
    ion_pq_job_rec rec;
    int flagged;
    cfg = new($sformatf("sb-%s", fault.name()), 64, 8, fault % 2, 6);
    cfg.counts = '{40, 70};
    cfg.id_rule = '{1, fault == FaultNone ? 0 : 1};
    rec = env.make_job(cfg);
    rec.index = next_index++;
    rec.fetched = 0;
    sb.add_job(rec);
    ion_log::expected_failures = expect_flag ? 1000 : 0;
    if (fault == FaultDescPastProd) begin
      read(PqDesc, 8, sb.ring_base + addr_t'(rec.index % sb.ring_size) * PqDescBytes, 4);
    end
    run_job(rec, fault);
    if (fault == FaultReadInFlight) begin
      for (int unsigned j = 0; j < 4; j++) @(posedge clk);
    end
    flagged = expect_flag ? 1000 - ion_log::expected_failures : 0;
    ion_log::expected_failures = 0;
    if (expect_flag) begin
      ion_log::check(flagged > 0, $sformatf("the scoreboard missed %s", fault.name()));
      $display("%s: %0d failures flagged", fault.name(), flagged);
    end else begin
      $display("%s: clean", fault.name());
    end
  endtask

  // Two jobs whose completion records come in the wrong order
  task automatic order_scenario();
    ion_pq_job_cfg cfg;
    ion_pq_job_rec recs[2];
    int unsigned open[2];
    int flagged;
    foreach (recs[i]) begin
      cfg = new($sformatf("sb-order-%0d", i), 64, 16, i, 3);
      cfg.counts = '{20};
      cfg.id_rule = '{0};
      recs[i] = env.make_job(cfg);
      recs[i].index = next_index++;
      sb.add_job(recs[i]);
    end
    ion_log::expected_failures = 1000;
    read(PqDesc, 8, sb.ring_base + addr_t'(recs[0].index % sb.ring_size) * PqDescBytes, 4);
    foreach (recs[i]) job_reads(recs[i], FaultNone, 0);
    foreach (recs[i]) job_results(recs[i], FaultNone, open[i]);
    job_completion(recs[1], FaultNone, 0);
    flagged = 1000 - ion_log::expected_failures;
    ion_log::expected_failures = 0;
    ion_log::check(flagged > 0, "the scoreboard missed FaultCplOrder");
    $display("FaultCplOrder: %0d failures flagged", flagged);
  endtask

  initial begin
    sys.rst_n = 1;
    sys.cycle = 0;
    env = new(sys, mem_if, reg_if);
    sb = env.sb;
    env.ring_size = 8;
    sb.set_ring(48'h0C00_0000_0000, 8, 48'h0C00_0001_0000);
    next_index = 0;
    data_id = 0;
    id_read_id = 0;
    repeat (2) @(posedge clk);

    // Legal traffic first, then each fault on a job of its own
    scenario(FaultNone, 0);
    scenario(FaultNone, 0);
    for (int f = FaultSkipBeat; f <= FaultIdReadId; f++) begin
      if (f == FaultCplOrder) continue;

      // Start every faulty job on fresh streams
      sb.set_ring(48'h0C00_0000_0000 + 48'(f) * 48'h10_0000, 8, 48'h0C00_0001_0000 + 48'(f) * 48'h10_0000);
      sb.last_data_id = -1;
      sb.last_id_read_id = -1;
      next_index = 0;
      scenario(fault_e'(f), 1);
      sb.jobs.delete();
    end
    sb.set_ring(48'h0C00_0100_0000, 8, 48'h0C00_0101_0000);
    sb.last_data_id = -1;
    next_index = 0;
    order_scenario();
    sb.jobs.delete();
    $display("%0d checks, %0d errors", ion_log::checks, ion_log::errors);
    if (ion_log::errors != 0 || ion_log::checks == 0) $fatal(1, "scoreboard checks failed");
    $finish;
  end

endmodule
