// Memory model and register driver checks

module tb_ion_bfm;

  import ion_pkg::*;
  import ion_ref_pkg::*;
  import ion_tb_pkg::*;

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

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // Register slave with random stalls: a RAM of 256 words
  logic [31:0] regs[256];
  logic aw_seen;
  logic w_seen;
  logic [15:0] aw_addr;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  int unsigned stall;

  always @(posedge clk) begin
    stall = $urandom_range(0, 99);
    if (!sys.rst_n) begin
      reg_if.rsp <= '0;
      aw_seen <= 0;
      w_seen <= 0;
      reg_if.irq <= 0;
    end else begin
      reg_if.rsp.aw_ready <= !aw_seen && stall < 60;
      reg_if.rsp.w_ready <= !w_seen && stall > 30;
      reg_if.rsp.ar_ready <= !reg_if.rsp.r_valid && stall < 50;
      if (reg_if.req.aw_valid && reg_if.rsp.aw_ready) begin
        aw_seen <= 1;
        aw_addr <= reg_if.req.aw.addr;
        reg_if.rsp.aw_ready <= 0;
      end
      if (reg_if.req.w_valid && reg_if.rsp.w_ready) begin
        w_seen <= 1;
        w_data <= reg_if.req.w.data;
        w_strb <= reg_if.req.w.strb;
        reg_if.rsp.w_ready <= 0;
      end
      if (aw_seen && w_seen && !reg_if.rsp.b_valid) begin
        for (int b = 0; b < 4; b++) if (w_strb[b]) regs[aw_addr[9:2]][b*8+:8] <= w_data[b*8+:8];
        reg_if.rsp.b_valid <= 1;
        reg_if.rsp.b_resp <= aw_addr[15] ? RespSlvErr : RespOkay;
        aw_seen <= 0;
        w_seen <= 0;
      end
      if (reg_if.rsp.b_valid && reg_if.req.b_ready) reg_if.rsp.b_valid <= 0;
      if (reg_if.req.ar_valid && reg_if.rsp.ar_ready) begin
        reg_if.rsp.ar_ready <= 0;
        reg_if.rsp.r_valid <= 1;
        reg_if.rsp.r.data <= regs[reg_if.req.ar.addr[9:2]];
        reg_if.rsp.r.resp <= RespOkay;
      end
      if (reg_if.rsp.r_valid && reg_if.req.r_ready) reg_if.rsp.r_valid <= 0;
    end
  end

  // Manager side: issue reads and writes and check what returns
  ion_mem mem;
  ion_err_map errs;
  ion_axi_mem axi;
  ion_lite_drv drv;
  addr_t issued_addr[32][$];
  int unsigned issued_len[32][$];
  int unsigned beat_of[32];
  int unsigned reads_done;
  int unsigned reordered;
  longint unsigned last_id_cycle[32];
  int unsigned last_id;
  int passed;
  int failed;

  function automatic void expect_true(bit ok, string msg);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", msg);
    end
  endfunction

  // Return checks on every edge
  always @(posedge clk) begin
    if (sys.rst_n && mem_if.rsp.r_valid && mem_if.req.r_ready) begin
      ion_axi_r_t r;
      addr_t a;
      r = mem_if.rsp.r;
      a = issued_addr[r.id][0] + beat_of[r.id] * 32;
      expect_true(issued_addr[r.id].size() != 0, $sformatf("read data for idle ID %0d", r.id));
      if (r.data !== mem.read_beat(a) && r.data !== {8{32'hDEAD_7FA1}}) begin
        expect_true(0, $sformatf("ID %0d beat %0d of 0x%012h: wrong data %h, memory %h", r.id, beat_of[r.id],
                                 issued_addr[r.id][0], r.data[63:0], mem.read_beat(a)));
      end
      expect_true(r.resp == errs.lookup(KindRow, a) || r.id >= 16,
                  $sformatf("ID %0d beat at 0x%012h: resp %0d", r.id, a, r.resp));
      expect_true(r.last == (beat_of[r.id] == issued_len[r.id][0]), "RLAST misplaced");
      if (r.id != last_id && beat_of[r.id] == 0 && r.id < 16) reordered++;
      last_id = r.id;
      beat_of[r.id]++;
      if (r.last) begin
        beat_of[r.id] = 0;
        void'(issued_addr[r.id].pop_front());
        void'(issued_len[r.id].pop_front());
        reads_done++;
      end
    end
  end

  task automatic issue_read(int id, addr_t addr, int len);
    mem_if.req.ar.id <= id;
    mem_if.req.ar.addr <= addr;
    mem_if.req.ar.len <= len;
    mem_if.req.ar.size <= 3'd5;
    mem_if.req.ar.burst <= 2'b01;
    mem_if.req.ar.cache <= 4'b0010;
    mem_if.req.ar.lock <= 0;
    mem_if.req.ar.prot <= 0;
    mem_if.req.ar.qos <= 0;
    mem_if.req.ar_valid <= 1;
    issued_addr[id].push_back(addr);
    issued_len[id].push_back(len);
    do @(posedge clk); while (!mem_if.rsp.ar_ready);
    mem_if.req.ar_valid <= 0;

    // Return one cycle later, because one simulator misorders two nonblocking writes of
    // one signal from a module task in the same time step
    @(posedge clk);
  endtask

  task automatic issue_write(addr_t addr, int len, beat_t data[$], output logic [1:0] resp);
    mem_if.req.aw.id <= 0;
    mem_if.req.aw.addr <= addr;
    mem_if.req.aw.len <= len;
    mem_if.req.aw.size <= 3'd5;
    mem_if.req.aw.burst <= 2'b01;
    mem_if.req.aw.cache <= 4'b0010;
    mem_if.req.aw.lock <= 0;
    mem_if.req.aw.prot <= 0;
    mem_if.req.aw.qos <= 0;
    mem_if.req.aw_valid <= 1;
    do @(posedge clk); while (!mem_if.rsp.aw_ready);
    mem_if.req.aw_valid <= 0;
    for (int k = 0; k <= len; k++) begin
      mem_if.req.w.data <= data[k];
      mem_if.req.w.strb <= '1;
      mem_if.req.w.last <= (k == len);
      mem_if.req.w_valid <= 1;
      do @(posedge clk); while (!mem_if.rsp.w_ready);
    end
    mem_if.req.w_valid <= 0;
    do @(posedge clk); while (!mem_if.rsp.b_valid);
    resp = mem_if.rsp.b.resp;
  endtask

  initial begin
    addr_t base;
    logic [31:0] data;
    logic [1:0] resp;
    beat_t wdata[$];
    int errors_before;

    sys.rst_n = 0;
    mem_if.req = '0;
    mem_if.rsp = '0;
    reg_if.req = '0;
    mem = new();
    errs = new();
    axi = new(mem_if, sys, mem, errs, 42);
    axi.lat_min = 20;
    axi.lat_max = 120;
    axi.interleave_pct = 0;
    drv = new(reg_if, sys, 9);
    fork
      axi.run();
    join_none
    repeat (5) @(posedge clk);
    sys.rst_n <= 1;
    mem_if.req.r_ready <= 1;
    mem_if.req.b_ready <= 1;
    repeat (2) @(posedge clk);

    // Register driver against the stalling slave
    $display("checking the register driver");
    for (int i = 0; i < 40; i++) drv.write(16'(4 * i), 32'hA500_0000 + i);
    for (int i = 0; i < 40; i++) begin
      drv.read(16'(4 * i), data);
      expect_true(data == 32'hA500_0000 + i, $sformatf("register %0d reads 0x%08h", i, data));
    end
    drv.write_resp(16'h0010, 32'h0000_FFFF, 4'b0011, resp);
    drv.read(16'h0010, data);
    expect_true(data == 32'hA500_FFFF, $sformatf("strobed write gave 0x%08h", data));
    drv.write_resp(16'h8000, 0, 4'hF, resp);
    expect_true(resp == RespSlvErr, "error response not returned by the driver");
    fork
      drv.poll(16'h0040, 32'hFF, 32'h5A, 5000, data);
      begin
        repeat (300) @(posedge clk);
        drv.write(16'h0040, 32'h5A);
      end
    join
    expect_true(data[7:0] == 8'h5A, "poll returned before the value arrived");

    // Reads over many IDs, with errors on one beat
    $display("checking the memory model");
    base = 48'h0123_4560_0000;
    mem.add_generated(base, base + 65536, 7, 100, 140);
    axi.add_region(1, 1, base, base + 65536);
    errs.add(KindRow, base + 32'h1040, base + 32'h1060, RespSlvErr);
    for (int n = 0; n < 300; n++) begin
      int id;
      int len;
      addr_t a;
      id = $urandom_range(0, 15);
      len = $urandom_range(0, 15);
      a = base + 32 * $urandom_range(0, 2047);
      if (a[11:0] + (len + 1) * 32 > 4096) len = (4096 - a[11:0]) / 32 - 1;
      while (axi.row_reads_out > 120 || axi.row_beats_out > 512 - 16) @(posedge clk);
      issue_read(id, a, len);
    end
    issue_read(3, base + 32'h1040, 0);
    wait (reads_done == 301);
    expect_true(reordered > 10, $sformatf("only %0d reads returned out of issue order", reordered));
    expect_true(axi.max_row_reads_out > 20, "reads never overlapped");
    $display("%0d reads, %0d returned across IDs out of order, %0d at most outstanding",
             reads_done, reordered, axi.max_row_reads_out);

    // Writes land in memory and error ranges answer SLVERR
    wdata.delete();
    for (int k = 0; k < 4; k++) wdata.push_back({8{32'h1111_0000 + k}});
    issue_write(base + 32'h2_0000, 3, wdata, resp);
    expect_true(resp == RespOkay, "write answered with an error");
    expect_true(mem.read_beat(base + 32'h2_0000 + 64) == wdata[2], "written beat not in memory");
    errs.add(KindWrite, base + 32'h3_0000, base + 32'h3_0020, RespDecErr);
    issue_write(base + 32'h3_0000, 0, wdata, resp);
    expect_true(resp == RespDecErr, "write error range not answered with DECERR");

    // Rule breaks are flagged: a read across 4 KB and one after retirement
    errors_before = ion_log::errors;
    ion_log::expected_failures = 2;
    issue_read(4, base + 32'h0FE0, 1);
    wait (reads_done == 302);
    axi.retire(1, 1);
    issue_read(5, base + 32'h0100, 0);
    wait (reads_done == 303);
    expect_true(ion_log::expected_failures == 0 && ion_log::errors == errors_before, $sformatf(
                "%0d of 2 rule breaks flagged", 2 - ion_log::expected_failures));

    expect_true(ion_log::errors == 0, "memory model flagged a legal access");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
