// Memory port unit test

module tb_memport;
  import ion_pkg::*;

  localparam int unsigned TimeoutCycles = 200_000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned Requesters = 3;
  localparam int unsigned ReqDesc = 0;
  localparam int unsigned ReqMeta = 1;
  localparam int unsigned ReqRow = 2;

  typedef struct {
    int unsigned          requester;
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
  } read_burst_t;

  typedef struct {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } read_beat_t;

  typedef struct {
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [JobWidth-1:0]  job;
    logic                 cpl;
    logic [DataWidth-1:0] data[$];
  } write_burst_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  int unsigned                 live_cycles;
  int unsigned                 cycle;
  int unsigned                 errors;
  int unsigned                 passed;
  int unsigned                 failed;

  ion_axi_req_t                mem_req;
  ion_axi_rsp_t                mem_rsp;
  logic                        ar_valid         [Requesters];
  logic                        ar_ready         [Requesters];
  ion_rd_req_t                 ar_req           [Requesters];
  logic                        r_valid          [Requesters];
  ion_rd_rsp_t                 r_beat           [Requesters];
  logic                        wr_aw_valid;
  logic                        wr_aw_ready;
  ion_wr_req_t                 wr_aw;
  logic                        wr_w_valid;
  logic                        wr_w_ready;
  ion_wr_beat_t                wr_w;
  logic         [ NumJobs-1:0] wr_busy;
  logic         [ NumJobs-1:0] wr_err;
  logic                        wr_err_clr_valid;
  logic         [JobWidth-1:0] wr_err_clr_job;
  logic                        cpl_rsp_valid;
  logic         [JobWidth-1:0] cpl_rsp_job;
  logic                        cpl_rsp_err;

  // Test bench state
  read_burst_t                 ar_expected      [Requesters] [$];
  read_burst_t                 ar_pending       [int]        [$];
  int unsigned                 ar_beat          [int];
  read_beat_t                  r_expected       [Requesters] [$];
  write_burst_t                aw_expected      [         $];
  write_burst_t                w_expected       [         $];
  write_burst_t                b_order          [         $];
  int unsigned                 w_beat;
  int                          aw_on_bus;
  int                          w_on_bus;
  write_burst_t                w_to_send        [         $];
  int unsigned                 aw_taken         [   NumJobs];
  int unsigned                 b_counted        [   NumJobs];
  int unsigned                 b_counted_next   [   NumJobs];
  bit                          err_model        [   NumJobs];
  bit                          err_next         [   NumJobs];
  bit                          cpl_expected;
  logic         [JobWidth-1:0] cpl_expected_job;
  bit                          cpl_expected_err;
  int unsigned                 reads_routed;
  int unsigned                 writes_answered;
  int unsigned                 ar_rate;
  int unsigned                 r_rate;
  int unsigned                 aw_rate;
  int unsigned                 w_rate;
  int unsigned                 b_rate;
  bit                          hold_b;
  bit                          traffic_on;

  always #5 clk = ~clk;

  ion_memport #(
      .Cfg      (IonCfgS),
      .axi_req_t(ion_axi_req_t),
      .axi_rsp_t(ion_axi_rsp_t)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem_req_o         (mem_req),
      .mem_rsp_i         (mem_rsp),
      .desc_ar_valid_i   (ar_valid[ReqDesc]),
      .desc_ar_ready_o   (ar_ready[ReqDesc]),
      .desc_ar_i         (ar_req[ReqDesc]),
      .desc_r_valid_o    (r_valid[ReqDesc]),
      .desc_r_o          (r_beat[ReqDesc]),
      .meta_ar_valid_i   (ar_valid[ReqMeta]),
      .meta_ar_ready_o   (ar_ready[ReqMeta]),
      .meta_ar_i         (ar_req[ReqMeta]),
      .meta_r_valid_o    (r_valid[ReqMeta]),
      .meta_r_o          (r_beat[ReqMeta]),
      .row_ar_valid_i    (ar_valid[ReqRow]),
      .row_ar_ready_o    (ar_ready[ReqRow]),
      .row_ar_i          (ar_req[ReqRow]),
      .row_r_valid_o     (r_valid[ReqRow]),
      .row_r_o           (r_beat[ReqRow]),
      .wr_aw_valid_i     (wr_aw_valid),
      .wr_aw_ready_o     (wr_aw_ready),
      .wr_aw_i           (wr_aw),
      .wr_w_valid_i      (wr_w_valid),
      .wr_w_ready_o      (wr_w_ready),
      .wr_w_i            (wr_w),
      .wr_busy_o         (wr_busy),
      .wr_err_o          (wr_err),
      .wr_err_clr_valid_i(wr_err_clr_valid),
      .wr_err_clr_job_i  (wr_err_clr_job),
      .cpl_rsp_valid_o   (cpl_rsp_valid),
      .cpl_rsp_job_o     (cpl_rsp_job),
      .cpl_rsp_err_o     (cpl_rsp_err)
  );

  function automatic void report(input string what);
    errors++;
    if (errors <= 20) begin
      $error("[tb_memport] cycle %0d: %s", cycle, what);
    end
    if (errors > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_memport] stopping after %0d errors", errors);
    end
  endfunction

  function automatic int unsigned requester_of(input logic [IdWidth-1:0] id);
    if (id == DescId) begin
      return ReqDesc;
    end
    if (id == MetaId) begin
      return ReqMeta;
    end
    return ReqRow;
  endfunction

  // Draw a page-safe burst
  function automatic read_burst_t random_read(input int unsigned requester);
    read_burst_t burst;
    int unsigned start;
    burst.requester = requester;
    burst.len = 8'($urandom_range(15));
    start = $urandom_range(127 - int'(burst.len));
    burst.addr = {AddrWidth'($urandom_range(65535)), 12'(start * BeatBytes)};
    case (requester)
      ReqDesc: burst.id = DescId;
      ReqMeta: burst.id = MetaId;
      default: burst.id = IdWidth'($urandom_range(NumRowIds - 1));
    endcase
    return burst;
  endfunction

  function automatic write_burst_t random_write(input bit cpl);
    write_burst_t burst;
    int unsigned  start;
    burst.cpl = cpl;
    burst.job = JobWidth'($urandom_range(NumJobs - 1));
    burst.len = cpl ? 8'd0 : 8'($urandom_range(15));
    start = $urandom_range(127 - int'(burst.len));
    burst.addr = {AddrWidth'($urandom_range(65535)), 12'(start * BeatBytes)};
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      burst.data.push_back({8{$urandom}});
    end
    return burst;
  endfunction

  // Requester drivers
  task automatic send_reads(input int unsigned requester, input int unsigned count,
                            input int unsigned rate);
    for (int unsigned index = 0; index < count; index++) begin
      read_burst_t burst;
      burst = random_read(requester);
      while ($urandom_range(
          99
      ) >= rate) begin
        @(negedge clk);
      end
      ar_valid[requester] = 1'b1;
      ar_req[requester].id = burst.id;
      ar_req[requester].addr = burst.addr;
      ar_req[requester].len = burst.len;
      do begin
        @(posedge clk);
      end while (!ar_ready[requester]);
      ar_expected[requester].push_back(burst);
      @(negedge clk);
      ar_valid[requester] = 1'b0;
      ar_req[requester]   = '0;
    end
  endtask

  task automatic send_writes(input int unsigned count, input int unsigned cpl_percent);
    for (int unsigned index = 0; index < count; index++) begin
      write_burst_t burst;
      burst = random_write($urandom_range(99) < cpl_percent);
      while ($urandom_range(
          99
      ) >= aw_rate) begin
        @(negedge clk);
      end
      wr_aw_valid = 1'b1;
      wr_aw.addr  = burst.addr;
      wr_aw.len   = burst.len;
      wr_aw.job   = burst.job;
      wr_aw.cpl   = burst.cpl;
      w_to_send.push_back(burst);
      do begin
        @(posedge clk);
      end while (!wr_aw_ready);
      aw_expected.push_back(burst);
      b_order.push_back(burst);
      @(negedge clk);
      wr_aw_valid = 1'b0;
    end
  endtask

  // Send W beats in burst order
  initial begin
    wr_w_valid = 1'b0;
    wr_w       = '0;
    forever begin
      @(negedge clk);
      if (rst_n && w_to_send.size() != 0 && $urandom_range(99) < w_rate) begin
        write_burst_t burst;
        burst = w_to_send.pop_front();
        w_expected.push_back(burst);
        for (int unsigned beat = 0; beat <= burst.len && rst_n; beat++) begin
          wr_w_valid = 1'b1;
          wr_w.data  = burst.data[beat];
          wr_w.last  = (beat == burst.len);
          do begin
            @(posedge clk);
          end while (!wr_w_ready && rst_n);
          @(negedge clk);
          wr_w_valid = 1'b0;
        end
      end
    end
  end

  // Subordinate: ready signals and read data
  always @(negedge clk) begin
    int keys[$];
    mem_rsp.ar_ready <= rst_n && ($urandom_range(99) < ar_rate);
    mem_rsp.aw_ready <= rst_n && ($urandom_range(99) < aw_rate);
    mem_rsp.w_ready  <= rst_n && ($urandom_range(99) < w_rate);
    mem_rsp.r_valid  <= 1'b0;
    mem_rsp.b_valid  <= 1'b0;
    keys.delete();
    foreach (ar_pending[id]) begin
      if (ar_pending[id].size() != 0) begin
        keys.push_back(id);
      end
    end
    if (rst_n && keys.size() != 0 && $urandom_range(99) < r_rate) begin
      int          id;
      read_burst_t burst;
      int unsigned roll;
      id = keys[$urandom_range(keys.size()-1)];
      burst = ar_pending[id][0];
      roll = $urandom_range(99);
      mem_rsp.r_valid <= 1'b1;
      mem_rsp.r.id    <= IdWidth'(id);
      mem_rsp.r.data  <= {8{$urandom}};
      mem_rsp.r.resp  <= (roll < 5) ? RespSlvErr : (roll < 10) ? RespDecErr : RespOkay;
      mem_rsp.r.last  <= (ar_beat[id] == burst.len);
    end
    if (rst_n && !hold_b && aw_on_bus > 0 && w_on_bus > 0 && $urandom_range(99) < b_rate) begin
      int unsigned roll;
      roll = $urandom_range(99);
      mem_rsp.b_valid <= 1'b1;
      mem_rsp.b.id    <= WriteId;
      mem_rsp.b.resp  <= (roll < 10) ? RespSlvErr : (roll < 20) ? RespDecErr : RespOkay;
    end
  end

  // Check every edge
  always @(posedge clk) begin
    cycle++;
    live_cycles = rst_n ? live_cycles + 1 : 0;
    if (!rst_n) begin
      foreach (ar_ready[requester]) begin
        if (ar_ready[requester] !== 1'b0) begin
          report($sformatf("requester %0d ready in reset", requester));
        end
      end
      if (wr_aw_ready !== 1'b0 || wr_w_ready !== 1'b0 || mem_req.r_ready !== 1'b0
          || mem_req.b_ready !== 1'b0 || mem_req.ar_valid !== 1'b0 || mem_req.aw_valid !== 1'b0
          || mem_req.w_valid !== 1'b0) begin
        report("ready or valid high in reset");
      end
    end else begin
      check_reads();
      check_writes();
    end
  end

  // Read side checks
  function automatic void check_reads();
    // Fixed priority
    if (ar_ready[ReqRow] && (ar_valid[ReqDesc] || ar_valid[ReqMeta])) begin
      report("row read granted over a descriptor or metadata read");
    end
    if (ar_ready[ReqMeta] && ar_valid[ReqDesc]) begin
      report("metadata read granted over a descriptor read");
    end

    // Routed read data, one cycle after the bus
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      if (r_valid[requester] === 1'b1) begin
        if (r_expected[requester].size() == 0) begin
          report($sformatf("requester %0d got read data that was not sent", requester));
        end else begin
          read_beat_t expected;
          expected = r_expected[requester].pop_front();
          if (r_beat[requester].id !== expected.id || r_beat[requester].data !== expected.data
              || r_beat[requester].resp !== expected.resp
              || r_beat[requester].last !== expected.last) begin
            report($sformatf(
                   "requester %0d: beat ID %0d resp %0d last %b, expected ID %0d resp %0d last %b",
                   requester,
                   r_beat[requester].id,
                   r_beat[requester].resp,
                   r_beat[requester].last,
                   expected.id,
                   expected.resp,
                   expected.last
                   ));
          end
          reads_routed++;
        end
      end else if (r_valid[requester] !== 1'b0) begin
        report($sformatf("requester %0d valid unknown", requester));
      end
      if (r_expected[requester].size() != 0) begin
        report($sformatf("requester %0d: read data late", requester));
        r_expected[requester].delete();
      end
    end

    // AR on the bus
    if (mem_req.r_ready !== 1'b1 && live_cycles > 1) begin
      report("RREADY low out of reset");
    end
    if (mem_req.ar_valid && mem_rsp.ar_ready) begin
      int unsigned requester;
      requester = requester_of(mem_req.ar.id);
      if (ar_expected[requester].size() == 0) begin
        report($sformatf("AR on ID %0d that no requester sent", mem_req.ar.id));
      end else begin
        read_burst_t expected;
        expected = ar_expected[requester].pop_front();
        if (mem_req.ar.id !== expected.id || mem_req.ar.addr !== expected.addr
            || mem_req.ar.len !== expected.len) begin
          report($sformatf(
                 "AR ID %0d addr %h len %0d, expected ID %0d addr %h len %0d",
                 mem_req.ar.id,
                 mem_req.ar.addr,
                 mem_req.ar.len,
                 expected.id,
                 expected.addr,
                 expected.len
                 ));
        end
        if (mem_req.ar.size !== 3'd5 || mem_req.ar.burst !== 2'b01 || mem_req.ar.cache !== 4'b0010
            || mem_req.ar.lock !== 1'b0 || mem_req.ar.prot !== 3'd0 || mem_req.ar.qos !== 4'd0) begin
          report("AR attributes wrong");
        end
        ar_pending[int'(mem_req.ar.id)].push_back(expected);
        if (!ar_beat.exists(int'(mem_req.ar.id))) begin
          ar_beat[int'(mem_req.ar.id)] = 0;
        end
      end
    end

    // R taken on the bus
    if (mem_rsp.r_valid) begin
      int         id;
      read_beat_t beat;
      id = int'(mem_rsp.r.id);
      beat.id = mem_rsp.r.id;
      beat.data = mem_rsp.r.data;
      beat.resp = mem_rsp.r.resp;
      beat.last = mem_rsp.r.last;
      r_expected[requester_of(mem_rsp.r.id)].push_back(beat);
      if (mem_rsp.r.last) begin
        void'(ar_pending[id].pop_front());
        ar_beat[id] = 0;
      end else begin
        ar_beat[id]++;
      end
    end
  endfunction

  // Write side checks
  function automatic void check_writes();
    bit answered;
    bit answered_cpl;
    logic [JobWidth-1:0] answered_job;
    bit answered_err;

    if (mem_req.b_ready !== 1'b1 && live_cycles > 1) begin
      report("BREADY low out of reset");
    end

    // Busy and error flags against the model
    for (int unsigned job = 0; job < NumJobs; job++) begin
      bit busy;
      busy = (aw_taken[job] != b_counted[job]);
      if (wr_busy[job] !== busy) begin
        report($sformatf("job %0d busy %b, expected %b", job, wr_busy[job], busy));
      end
      if (wr_err[job] !== err_model[job]) begin
        report($sformatf("job %0d error %b, expected %b", job, wr_err[job], err_model[job]));
      end
    end

    // Completion responses, one cycle after their B
    if (cpl_rsp_valid !== cpl_expected) begin
      report($sformatf("completion response valid %b, expected %b", cpl_rsp_valid, cpl_expected));
    end else if (cpl_expected && (cpl_rsp_job !== cpl_expected_job || cpl_rsp_err !== cpl_expected_err)) begin
      report($sformatf(
             "completion response job %0d err %b, expected job %0d err %b",
             cpl_rsp_job,
             cpl_rsp_err,
             cpl_expected_job,
             cpl_expected_err
             ));
    end

    // Clear requests act at this edge
    for (int unsigned job = 0; job < NumJobs; job++) begin
      b_counted[job] = b_counted_next[job];
    end
    if (wr_err_clr_valid) begin
      err_model[wr_err_clr_job] = 1'b0;
    end
    for (int unsigned job = 0; job < NumJobs; job++) begin
      if (err_next[job]) begin
        err_model[job] = 1'b1;
        err_next[job]  = 1'b0;
      end
    end
    cpl_expected = 1'b0;

    // Bursts taken from the merge side
    if (wr_aw_valid && wr_aw_ready && !wr_aw.cpl) begin
      aw_taken[wr_aw.job]++;
    end

    // AW and W on the bus
    if (mem_req.aw_valid && mem_rsp.aw_ready) begin
      if (aw_expected.size() == 0) begin
        report("AW that was not sent");
      end else begin
        write_burst_t expected;
        expected = aw_expected.pop_front();
        if (mem_req.aw.id !== WriteId || mem_req.aw.addr !== expected.addr
            || mem_req.aw.len !== expected.len || mem_req.aw.size !== 3'd5
            || mem_req.aw.burst !== 2'b01 || mem_req.aw.cache !== 4'b0010
            || mem_req.aw.lock !== 1'b0 || mem_req.aw.prot !== 3'd0 || mem_req.aw.qos !== 4'd0) begin
          report($sformatf(
                 "AW addr %h len %0d, expected addr %h len %0d",
                 mem_req.aw.addr,
                 mem_req.aw.len,
                 expected.addr,
                 expected.len
                 ));
        end
        aw_on_bus++;
      end
    end
    if (mem_req.w_valid && mem_rsp.w_ready) begin
      if (w_expected.size() == 0) begin
        report("W beat with no burst");
      end else begin
        if (mem_req.w.data !== w_expected[0].data[w_beat] || mem_req.w.strb !== '1
            || mem_req.w.last !== (w_beat == w_expected[0].len)) begin
          report($sformatf("W beat %0d of a burst wrong (last %b)", w_beat, mem_req.w.last));
        end
        if (w_beat == w_expected[0].len) begin
          void'(w_expected.pop_front());
          w_beat = 0;
          w_on_bus++;
        end else begin
          w_beat++;
        end
      end
    end

    // B on the bus
    if (mem_rsp.b_valid) begin
      write_burst_t track;
      track = b_order.pop_front();
      aw_on_bus--;
      w_on_bus--;
      answered_err = mem_rsp.b.resp[1];
      if (track.cpl) begin
        cpl_expected     = 1'b1;
        cpl_expected_job = track.job;
        cpl_expected_err = answered_err;
      end else begin
        b_counted_next[track.job]++;
        if (answered_err) begin
          err_next[track.job] = 1'b1;
        end
      end
      writes_answered++;
    end
  endfunction

  // Drive error clears at random
  initial begin
    wr_err_clr_valid = 1'b0;
    wr_err_clr_job   = '0;
    forever begin
      @(negedge clk);
      wr_err_clr_valid = traffic_on && rst_n && ($urandom_range(99) < 3);
      wr_err_clr_job   = JobWidth'($urandom_range(NumJobs - 1));
    end
  end

  task automatic reset_model();
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      ar_expected[requester].delete();
      r_expected[requester].delete();
    end
    ar_pending.delete();
    ar_beat.delete();
    aw_expected.delete();
    w_expected.delete();
    b_order.delete();
    w_to_send.delete();
    w_beat    = 0;
    aw_on_bus = 0;
    w_on_bus  = 0;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      aw_taken[job]       = 0;
      b_counted[job]      = 0;
      b_counted_next[job] = 0;
      err_model[job]      = 1'b0;
      err_next[job]       = 1'b0;
    end
    cpl_expected = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    foreach (ar_valid[requester]) begin
      ar_valid[requester] = 1'b0;
      ar_req[requester]   = '0;
    end
    wr_aw_valid = 1'b0;
    wr_aw       = '0;
    repeat (cycles) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
  endtask

  task automatic finish_case(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[tb_memport] %s: passed", name);
    end else begin
      failed++;
      $display("[tb_memport] %s: FAILED (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (busy_reads() || b_order.size() != 0 || w_to_send.size() != 0 || w_expected.size() != 0) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) begin
        report("traffic did not drain");
        break;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  function automatic bit busy_reads();
    foreach (ar_pending[id]) begin
      if (ar_pending[id].size() != 0) begin
        return 1'b1;
      end
    end
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      if (ar_expected[requester].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    int unsigned errors_before;
    int unsigned taken;

    mem_rsp     = '0;
    wr_aw_valid = 1'b0;
    wr_aw       = '0;
    hold_b      = 1'b0;
    traffic_on  = 1'b0;
    ar_rate     = 100;
    r_rate      = 100;
    aw_rate     = 100;
    w_rate      = 100;
    b_rate      = 100;
    foreach (ar_valid[requester]) begin
      ar_valid[requester] = 1'b0;
      ar_req[requester]   = '0;
    end
    reset_model();
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Priority with the AR channel stalled
    $display("[tb_memport] priority of three waiting requesters");
    errors_before = errors;
    ar_rate = 0;
    fork
      send_reads(ReqRow, 1, 100);
      send_reads(ReqMeta, 1, 100);
      send_reads(ReqDesc, 1, 100);
    join_none
    repeat (6) @(negedge clk);
    if (ar_expected[ReqDesc].size() != 1 || ar_expected[ReqMeta].size() != 1
        || ar_expected[ReqRow].size() != 0) begin
      report("descriptor and metadata reads were not taken ahead of the row read");
    end
    ar_rate = 100;
    wait fork;
    wait_idle();
    finish_case("priority", errors_before);

    // Random reads from all requesters
    $display("[tb_memport] random reads, routing by ID");
    errors_before = errors;
    ar_rate = 60;
    r_rate = 70;
    fork
      send_reads(ReqDesc, 60, 10);
      send_reads(ReqMeta, 150, 30);
      send_reads(ReqRow, 600, 90);
    join
    wait_idle();
    if (reads_routed < 1000) begin
      report($sformatf("only %0d read beats routed", reads_routed));
    end
    $display("[tb_memport] %0d read beats routed", reads_routed);
    finish_case("random reads", errors_before);

    // Writes with per-job counting
    $display("[tb_memport] random writes, per-job counting and completion responses");
    errors_before = errors;
    traffic_on = 1'b1;
    aw_rate = 70;
    w_rate = 70;
    b_rate = 50;
    send_writes(400, 15);
    wait_idle();
    traffic_on = 1'b0;
    $display("[tb_memport] %0d write responses checked", writes_answered);
    if (writes_answered < 400) begin
      report($sformatf("only %0d write responses", writes_answered));
    end
    finish_case("random writes", errors_before);

    // Outstanding bursts are bounded
    $display("[tb_memport] write bursts held without responses");
    errors_before = errors;
    hold_b = 1'b1;
    aw_rate = 100;
    w_rate = 100;
    taken = 0;
    fork
      send_writes(40, 0);
    join_none
    repeat (300) @(negedge clk);
    taken = b_order.size();
    if (taken < 16 || taken >= 40 || wr_aw_ready) begin
      report($sformatf("write channel took %0d bursts with every response held", taken));
    end
    $display("[tb_memport] %0d bursts outstanding when the port stopped", taken);
    hold_b = 1'b0;
    wait fork;
    wait_idle();
    finish_case("outstanding bound", errors_before);

    // Reset in mid-traffic, then a request in the first cycle after
    $display("[tb_memport] reset in mid-traffic");
    errors_before = errors;
    ar_rate = 50;
    r_rate = 50;
    fork
      begin
        fork
          send_reads(ReqRow, 1000, 90);
          send_reads(ReqMeta, 1000, 50);
          send_writes(1000, 10);
        join_none
        repeat (200) @(negedge clk);
        disable fork;
      end
    join
    apply_reset(3);
    ar_rate = 100;
    r_rate  = 100;
    aw_rate = 100;
    w_rate  = 100;
    fork
      send_reads(ReqDesc, 1, 100);
      send_reads(ReqRow, 20, 100);
      send_writes(20, 20);
    join
    wait_idle();
    finish_case("reset in mid-traffic", errors_before);

    $display("[tb_memport] %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("[tb_memport] %0d cases failed", failed);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "[tb_memport] timeout");
  end

endmodule
