// Control unit test

module tb_ctrl;
  import ion_pkg::*;
  import tb_ctrl_pkg::*;

  localparam int unsigned TimeoutCycles = 2_000_000;
  localparam int unsigned QuietLimit = 200_000;

  logic clk = 1'b0;
  tb_ctrl_if bus (.clk(clk));

  lite_agent   host;
  mem_agent    mem;
  vm_agent     vm;
  job_agent    jobs;
  ctrl_model   model;

  int unsigned passed;
  int unsigned failed;
  int unsigned irq_checks;
  bit          watch_drain;
  int          watch_ring;
  string       doc_path;

  always #5 clk = ~clk;

  ion_ctrl #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .reg_req_i         (bus.reg_req),
      .reg_rsp_o         (bus.reg_rsp),
      .irq_o             (bus.irq),
      .desc_ar_valid_o   (bus.desc_ar_valid),
      .desc_ar_ready_i   (bus.desc_ar_ready),
      .desc_ar_o         (bus.desc_ar),
      .desc_r_valid_i    (bus.desc_r_valid),
      .desc_r_i          (bus.desc_r),
      .stage_valid_o     (bus.stage_valid),
      .stage_o           (bus.stage),
      .stage_refused_i   (bus.stage_refused),
      .commit_valid_o    (bus.commit_valid),
      .commit_mask_o     (bus.commit_mask),
      .commit_refused_i  (bus.commit_refused),
      .commit_pending_i  (bus.commit_pending),
      .tbl_sel_o         (bus.tbl_sel),
      .tbl_gen_i         (bus.tbl_gen),
      .tbl_valid_i       (bus.tbl_valid),
      .tbl_q8_i          (bus.tbl_q8),
      .event_valid_i     (bus.event_valid),
      .event_i           (bus.event_head),
      .event_count_i     (bus.event_count),
      .event_pop_o       (bus.event_pop),
      .lookup_valid_o    (bus.lookup_valid),
      .lookup_ready_i    (bus.lookup_ready),
      .lookup_table_o    (bus.lookup_table),
      .lookup_slot_o     (bus.lookup_slot),
      .lookup_hold_o     (bus.lookup_hold),
      .lookup_rsp_valid_i(bus.lookup_rsp_valid),
      .lookup_desc_i     (bus.lookup_desc),
      .lookup_gen_i      (bus.lookup_gen),
      .slot_held_i       (bus.slot_held),
      .admit_valid_o     (bus.admit_valid),
      .admit_ready_i     (bus.admit_ready),
      .admit_o           (bus.admit),
      .ring_abort_o      (bus.ring_abort),
      .job_table_o       (bus.job_table),
      .cpl_valid_i       (bus.cpl_valid),
      .cpl_job_i         (bus.cpl_job),
      .cpl_err_i         (bus.cpl_err)
  );

  // Drive at the falling edge and sample just before the rising edge
  // Reset falls after time zero, so flops that start from a random state see its edge
  initial begin
    bus.rst_n = 1'b1;
    #1 bus.rst_n = 1'b0;
    forever begin
      @(negedge clk);
      if (host != null) begin
        host.drive();
        mem.drive();
        vm.drive();
        jobs.drive();
      end
      #4;
      if (host != null) begin
        if (!bus.rst_n) begin
          if (bus.reg_rsp.aw_ready || bus.reg_rsp.w_ready || bus.reg_rsp.ar_ready ||
              bus.reg_rsp.b_valid || bus.reg_rsp.r_valid || bus.desc_ar_valid || bus.lookup_valid ||
              bus.admit_valid || bus.stage_valid || bus.commit_valid || bus.event_pop) begin
            tb_log::fail("ready or valid output high in reset");
          end
        end else begin
          host.sample();
          mem.sample();
          vm.sample();
          jobs.sample();
          model.every_cycle();
          if (watch_drain && bus.irq) begin
            irq_checks++;
            if (!model.idle(watch_ring)) begin
              tb_log::fail($sformatf(
                           "drain cause of ring %0d set with %0d fetched, %0d completed",
                           watch_ring,
                           model.fetched[watch_ring],
                           model.completed[watch_ring]
                           ));
            end
            watch_drain = 1'b0;
          end
        end
      end
      tb_log::cycle++;
    end
  end

  // Stop a hung run
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "[tb_ctrl] timeout");
  end

  // Stop a run once its errors pass a small count
  localparam int unsigned ErrorLimit = 20;

  always @(posedge clk) begin
    if (tb_log::errors > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "[tb_ctrl] stopping after %0d errors", tb_log::errors);
    end
  end

  // Register access helpers
  task automatic write_reg(input bit [15:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    host.write(addr, data, strb, resp);
    if (resp != RespOkay) tb_log::fail($sformatf("write 0x%h answered %0d", addr, resp));
  endtask

  task automatic read_reg(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    host.read(addr, data, resp);
    if (resp != RespOkay) tb_log::fail($sformatf("read 0x%h answered %0d", addr, resp));
  endtask

  task automatic expect_reg(input bit [15:0] addr, input bit [31:0] want, input string name);
    bit [31:0] data;
    read_reg(addr, data);
    if (data !== want) begin
      tb_log::fail($sformatf("%s (0x%h) reads 0x%h, expected 0x%h", name, addr, data, want));
    end
  endtask

  function automatic bit [15:0] ring_reg(int ring, bit [5:0] offset);
    return RegRingBase + 16'(ring) * RegRingStride + 16'(offset);
  endfunction

  // Reset value of a register in the build under test
  // The specification lists a register whose reset differs by build as "S value (S), Q value (Q)".
  function automatic bit [31:0] build_reset(input string name, input int doc_reset);
    int build_value;
    if (BuildQ && name == "CAPS") begin
      if (!doc_reset_tagged(name, "Q", build_value)) begin
        tb_log::fail("the specification gives no build Q reset value of CAPS");
        return 32'(doc_reset) | (32'd1 << CapsQuantBit);
      end
      return 32'(build_value);
    end
    return 32'(doc_reset);
  endfunction

  // Close a test with its verdict
  task automatic finish_test(input string name, input int unsigned errors_before);
    if (tb_log::errors == errors_before) begin
      passed++;
      $display("[tb_ctrl] PASS %s (cycle %0d)", name, tb_log::cycle);
    end else begin
      failed++;
      $display("[tb_ctrl] FAIL %s: %0d errors", name, tb_log::errors - errors_before);
    end
  endtask

  // Reset the block and the testbench models
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    bus.rst_n = 1'b0;
    host.flush();
    mem.flush();
    vm.flush();
    jobs.flush();
    model.reset();
    repeat (cycles) @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  // Write a descriptor into ring memory as the host does
  task automatic put_desc(input int ring, input int seq, input desc_s desc);
    bit [255:0] low;
    bit [255:0] high;
    bit [ 47:0] addr;
    low = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    high = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    low[5:0] = desc.table_id;
    low[9:8] = desc.mode;
    low[12] = desc.fmt;
    low[63:32] = desc.num_bags;
    low[111:64] = desc.offsets_addr;
    low[175:128] = desc.index_addr;
    low[239:192] = desc.weight_addr;
    high[47:0] = desc.out_addr;
    high[95:64] = desc.out_stride;
    high[127:96] = desc.num_indices;
    high[159:128] = desc.cookie;
    addr = model.desc_base[ring] + 48'((seq % (1 << model.size_log[ring])) * 64);
    mem.beats[addr[47:5]] = low;
    mem.beats[addr[47:5]+43'd1] = high;
    model.descs[ring][seq] = desc;
  endtask

  function automatic desc_s random_desc(int bad_rate);
    desc_s desc;
    desc.table_id     = 6'($urandom);
    desc.mode         = 2'($urandom_range(2));
    desc.fmt          = 1'($urandom);
    desc.num_bags     = $urandom_range(300);
    desc.offsets_addr = {16'($urandom), $urandom} & ~48'h3;
    desc.index_addr   = {16'($urandom), $urandom} & ~48'h3;
    desc.weight_addr  = {16'($urandom), $urandom} & ~48'h1;
    desc.out_addr     = {16'($urandom), $urandom} & ~48'h1F;
    desc.out_stride   = $urandom & ~32'h1F;
    desc.num_indices  = $urandom_range(5000);
    desc.cookie       = $urandom;
    if ($urandom_range(99) < bad_rate) begin
      unique case ($urandom_range(
          5
      ))
        0: desc.mode = 2'd3;
        1: desc.offsets_addr[0] = 1'b1;
        2: desc.index_addr[1] = 1'b1;
        3: begin
          desc.mode = 2'd1;
          desc.weight_addr[0] = 1'b1;
        end
        4: desc.out_addr[3] = 1'b1;
        default: desc.out_stride[4] = 1'b1;
      endcase
    end
    return desc;
  endfunction

  // Post descriptors on a ring and ring its doorbell
  task automatic post(input int ring, input int count, input int bad_rate = 0);
    for (int index = 0; index < count; index++) begin
      put_desc(ring, model.prod[ring] + index, random_desc(bad_rate));
    end
    write_reg(ring_reg(ring, RingProd), 32'(16'(model.prod[ring] + count)));
  endtask

  // Set a ring up while it is disabled
  task automatic setup_ring(input int ring, input bit [47:0] base, input int size_log,
                            input bit [47:0] cpl_base, input int weight);
    write_reg(ring_reg(ring, RingCtrl), 32'h0);
    write_reg(ring_reg(ring, RingDescLo), base[31:0]);
    write_reg(ring_reg(ring, RingDescHi), 32'(base[47:32]));
    write_reg(ring_reg(ring, RingSize), 32'(size_log));
    write_reg(ring_reg(ring, RingCplLo), cpl_base[31:0]);
    write_reg(ring_reg(ring, RingCplHi), 32'(cpl_base[47:32]));
    write_reg(ring_reg(ring, RingWeight), 32'(weight));
  endtask

  // Fill the table directory of the version manager
  function automatic void random_tables();
    for (int table_id = 0; table_id < NumTables; table_id++) begin
      vm.active[table_id].valid  = ($urandom_range(9) != 0);
      vm.active[table_id].dim    = 9'(16 * $urandom_range(16, 4));
      vm.active[table_id].base   = {16'($urandom), $urandom} & ~48'h1F;
      vm.active[table_id].rows   = $urandom;
      vm.active[table_id].stride = 20'($urandom) & ~20'h1F;
      vm.active[table_id].reserved = '0;
      vm.active[table_id].q8 = 1'($urandom);
      vm.gen[table_id] = 16'($urandom);
    end
  endfunction

  // Wait until no descriptor, lookup or job is in flight
  task automatic wait_quiet();
    int unsigned start = tb_log::cycle;
    bit quiet;
    do begin
      repeat (8) @(posedge clk);
      quiet = model.fetch_order.size() == 0 && model.lookup_order.size() == 0 &&
          mem.reads.size() == 0 && vm.lookups.size() == 0 && jobs.running.size() == 0 &&
          host.writes.size() == 0;
      for (int ring = 0; ring < NumRings; ring++) begin
        if (model.may_fetch(ring) && model.cons[ring] != model.prod[ring]) quiet = 0;
      end
      for (int slot = 0; slot < NumJobs; slot++) if (model.busy[slot]) quiet = 0;
      if (tb_log::cycle - start > QuietLimit) begin
        tb_log::fail("engine never went quiet");
        return;
      end
    end while (!quiet);
    repeat (30) @(posedge clk);
  endtask

  // Compare every ring register and the global state with the model
  task automatic check_state(input string where);
    bit [31:0] cause;
    bit [31:0] enable;
    for (int ring = 0; ring < NumRings; ring++) begin
      expect_reg(ring_reg(ring, RingProd), 32'(16'(model.prod[ring])), $sformatf(
                 "%s ring %0d RING_PROD", where, ring));
      expect_reg(ring_reg(ring, RingCons), 32'(16'(model.cons[ring])), $sformatf(
                 "%s ring %0d RING_CONS", where, ring));
      expect_reg(ring_reg(ring, RingCplIdx), 32'(16'(model.cpl_idx[ring])), $sformatf(
                 "%s ring %0d RING_CPL_IDX", where, ring));
      expect_reg(ring_reg(ring, RingStatus), model.ring_status(ring), $sformatf(
                 "%s ring %0d RING_STATUS", where, ring));
      expect_reg(ring_reg(ring, RingCtrl), 32'(model.ctrl[ring]), $sformatf(
                 "%s ring %0d RING_CTRL", where, ring));
    end
    expect_reg(RegError, 32'(model.error), {where, " ERROR"});
    read_reg(RegIrqCause, cause);
    read_reg(RegIrqEnable, enable);
    if (cause !== 32'(model.cause)) begin
      tb_log::fail($sformatf("%s IRQ_CAUSE 0x%h, expected 0x%h", where, cause, model.cause));
    end
    if (bus.irq !== |(cause & enable))
      tb_log::fail($sformatf("%s irq_o disagrees with causes", where));
  endtask

  // Reset and the first access after it
  task automatic test_reset_access();
    int unsigned        errors = tb_log::errors;
    bit          [31:0] data;
    bit          [ 1:0] resp;
    bit          [ 1:0] write_resp;
    bit                 write_done;
    bit                 read_done;
    $display("[tb_ctrl] test reset_access: a write held during reset, a read at release");
    @(negedge clk);
    bus.rst_n = 1'b0;
    host.flush();
    fork
      begin
        host.write(RegIrqEnable, 32'h0000_00A5, 4'hF, write_resp);
        write_done = 1'b1;
      end
    join_none
    repeat (5) @(negedge clk);
    if (host.writes.size() != 1 || host.writes[0].aw_done || host.writes[0].w_done) begin
      tb_log::fail("write taken during reset");
    end
    bus.rst_n = 1'b1;
    host.read(RegId, data, resp);
    read_done = 1'b1;
    wait (write_done);
    if (data !== IdValue || resp != RespOkay)
      tb_log::fail($sformatf("ID read 0x%h at release", data));
    if (write_resp != RespOkay) tb_log::fail("write held in reset was not answered OKAY");
    expect_reg(RegIrqEnable, 32'h0000_00A5, "IRQ_ENABLE after the held write");
    write_reg(RegIrqEnable, 32'h0);

    // Both channels on the first cycle after a second reset
    apply_reset(3);
    fork
      host.read(RegCaps, data, resp);
      host.write(RegStageRows, 32'h1234_5678, 4'hF, write_resp);
    join
    if (data !== (32'h0010_4008 | (32'(BuildQ) << CapsQuantBit))) begin
      tb_log::fail($sformatf("CAPS 0x%h after reset", data));
    end
    expect_reg(RegStageRows, 32'h1234_5678, "STAGE_ROWS written at release");
    finish_test("reset_access", errors);
  endtask

  // Registers, reset values and access types, against the specification tables
  typedef struct {
    string     name;
    bit [15:0] pkg_addr;
    string     header;
    bit [31:0] fields;
  } reg_info_s;

  reg_info_s globals[$];
  reg_info_s rings  [$];

  function automatic void list_registers();
    globals = '{
        '{"ID", RegId, "ION_REG_ID", 32'h0},
        '{"CAPS", RegCaps, "ION_REG_CAPS", 32'h0},
        '{"STATUS", RegStatus, "ION_REG_STATUS", 32'h0},
        '{"ERROR", RegError, "ION_REG_ERROR", 32'hF},
        '{"IRQ_CAUSE", RegIrqCause, "ION_REG_IRQ_CAUSE", 32'h03FF_FFFF},
        '{"IRQ_ENABLE", RegIrqEnable, "ION_REG_IRQ_ENABLE", 32'h03FF_FFFF},
        '{"COMMIT_MASK_LO", RegCommitMaskLo, "ION_REG_COMMIT_MASK_LO", 32'hFFFF_FFFF},
        '{"COMMIT_MASK_HI", RegCommitMaskHi, "ION_REG_COMMIT_MASK_HI", 32'hFFFF_FFFF},
        '{"COMMIT", RegCommit, "ION_REG_COMMIT", 32'h0},
        '{"COMMIT_STATUS", RegCommitStatus, "ION_REG_COMMIT_STATUS", 32'h0},
        '{"STAGE_TABLE", RegStageTable, "ION_REG_STAGE_TABLE", 32'h3F},
        '{"STAGE_BASE_LO", RegStageBaseLo, "ION_REG_STAGE_BASE_LO", 32'hFFFF_FFFF},
        '{"STAGE_BASE_HI", RegStageBaseHi, "ION_REG_STAGE_BASE_HI", 32'hFFFF},
        '{"STAGE_ROWS", RegStageRows, "ION_REG_STAGE_ROWS", 32'hFFFF_FFFF},
        '{"STAGE_STRIDE", RegStageStride, "ION_REG_STAGE_STRIDE", 32'hF_FFFF},
        '{"STAGE_DIM", RegStageDim, "ION_REG_STAGE_DIM", 32'h11_01FF},
        '{"STAGE_WRITE", RegStageWrite, "ION_REG_STAGE_WRITE", 32'h0},
        '{"TABLE_SELECT", RegTableSelect, "ION_REG_TABLE_SELECT", 32'h3F},
        '{"TABLE_STATE", RegTableState, "ION_REG_TABLE_STATE", 32'h0},
        '{"EVENT_COUNT", RegEventCount, "ION_REG_EVENT_COUNT", 32'h0},
        '{"EVENT_HEAD", RegEventHead, "ION_REG_EVENT_HEAD", 32'h0},
        '{"EVENT_POP", RegEventPop, "ION_REG_EVENT_POP", 32'h0}
    };
    rings = '{
        '{"RING_DESC_LO", 16'(RingDescLo), "ION_RING_DESC_LO", 32'hFFFF_FFC0},
        '{"RING_DESC_HI", 16'(RingDescHi), "ION_RING_DESC_HI", 32'hFFFF},
        '{"RING_SIZE", 16'(RingSize), "ION_RING_SIZE", 32'hF},
        '{"RING_CPL_LO", 16'(RingCplLo), "ION_RING_CPL_LO", 32'hFFFF_FFE0},
        '{"RING_CPL_HI", 16'(RingCplHi), "ION_RING_CPL_HI", 32'hFFFF},
        '{"RING_PROD", 16'(RingProd), "ION_RING_PROD", 32'hFFFF},
        '{"RING_CONS", 16'(RingCons), "ION_RING_CONS", 32'h0},
        '{"RING_CPL_IDX", 16'(RingCplIdx), "ION_RING_CPL_IDX", 32'h0},
        '{"RING_WEIGHT", 16'(RingWeight), "ION_RING_WEIGHT", 32'hF},
        '{"RING_CTRL", 16'(RingCtrl), "ION_RING_CTRL", 32'hF},
        '{"RING_STATUS", 16'(RingStatus), "ION_RING_STATUS", 32'h0}
    };
  endfunction

  // Check one register of the map
  task automatic check_register(input string name, input bit [15:0] addr, input bit [31:0] fields);
    int doc_addr;
    int access;
    int reset;
    bit [31:0] data;
    bit [31:0] value;
    bit [3:0] strb;
    bit [31:0] mask;
    bit [31:0] want;
    void'(doc_reg(name, doc_addr, access, reset));
    reset = int'(build_reset(name, reset));
    expect_reg(addr, 32'(reset), {name, " reset value"});
    if (access inside {AccRw}) begin
      for (int round = 0; round < 3; round++) begin
        read_reg(addr, data);
        value = $urandom;
        strb  = (round == 0) ? 4'hF : 4'($urandom);
        for (int index = 0; index < 4; index++) mask[8*index+:8] = {8{strb[index]}};
        want = ((data & ~mask) | (value & mask)) & fields;
        write_reg(addr, value, strb);
        expect_reg(addr, want, $sformatf("%s after writing 0x%h strobes %b", name, value, strb));
      end
      write_reg(addr, 32'(reset));
    end else if (access inside {AccRo, AccW1c, AccRoW1c}) begin
      read_reg(addr, data);
      write_reg(addr, 32'h0);
      expect_reg(addr, data, {name, " after a write of zero"});
    end else if (access == AccCmd) begin
      expect_reg(addr, 32'h0, {name, " reads zero"});
    end else begin
      tb_log::fail($sformatf("%s has no access type in the specification", name));
    end
  endtask

  task automatic test_registers();
    int unsigned errors = tb_log::errors;
    int doc_addr;
    int access;
    int reset;
    bit [31:0] data;
    bit [1:0] resp;
    bit [15:0] unmapped[$] = '{
        16'h0018,
        16'h001C,
        16'h0030,
        16'h003C,
        16'h005C,
        16'h0068,
        16'h007C,
        16'h008C,
        16'h00FC,
        16'h012C,
        16'h013C,
        16'h02EC,
        16'h0300,
        16'h1000,
        16'hFFFC
    };
    $display("[tb_ctrl] test registers: reset values, access types and unmapped addresses");
    apply_reset(2);
    foreach (globals[index]) begin
      if (!doc_reg(globals[index].name, doc_addr, access, reset)) begin
        tb_log::fail({globals[index].name, " is missing from the specification"});
      end
      if (globals[index].name inside {"COMMIT", "STAGE_WRITE", "EVENT_POP", "ERROR", "IRQ_CAUSE"})
      begin
        expect_reg(globals[index].pkg_addr, 32'(reset), {globals[index].name, " reset value"});
      end else begin
        check_register(globals[index].name, globals[index].pkg_addr, globals[index].fields);
      end
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      foreach (rings[index]) begin
        check_register(rings[index].name, ring_reg(ring, 6'(rings[index].pkg_addr)),
                       rings[index].fields);
      end
    end

    // Enable is a plain bit while nothing is posted
    write_reg(ring_reg(3, RingCtrl), 32'h1);
    expect_reg(ring_reg(3, RingCtrl), 32'h1, "RING_CTRL enable");
    write_reg(ring_reg(3, RingCtrl), 32'h0);

    foreach (unmapped[index]) begin
      host.read(unmapped[index], data, resp);
      if (resp != RespSlvErr || data != 0) begin
        tb_log::fail($sformatf(
                     "read of unmapped 0x%h answered %0d with 0x%h", unmapped[index], resp, data));
      end
      host.write(unmapped[index], $urandom, 4'hF, resp);
      if (resp != RespSlvErr)
        tb_log::fail($sformatf("write of unmapped 0x%h answered %0d", unmapped[index], resp));
    end
    check_state("registers");
    finish_test("registers", errors);
  endtask

  // Header against the package and the specification
  task automatic test_header();
    int unsigned errors = tb_log::errors;
    int doc_addr;
    int access;
    int reset;
    int value;
    int base;
    int stride;
    ion_status_t status;
    string desc_fields[9] = '{
        "table",
        "num_bags",
        "offsets_addr",
        "index_addr",
        "weight_addr",
        "out_addr",
        "out_stride",
        "num_indices",
        "cookie"
    };
    string desc_macros[9] = '{
        "ION_DESC_CTRL",
        "ION_DESC_NUM_BAGS",
        "ION_DESC_OFFSETS_ADDR",
        "ION_DESC_INDEX_ADDR",
        "ION_DESC_WEIGHT_ADDR",
        "ION_DESC_OUT_ADDR",
        "ION_DESC_OUT_STRIDE",
        "ION_DESC_NUM_INDICES",
        "ION_DESC_COOKIE"
    };
    string cpl_fields[4] = '{"status", "first_bad_bag", "cookie", "index"};
    string cpl_macros[4] = '{
        "ION_CPL_STATUS",
        "ION_CPL_FIRST_BAD_BAG",
        "ION_CPL_COOKIE",
        "ION_CPL_INDEX"
    };
    string status_names[10] = '{
        "index_range",
        "bag_too_long",
        "bad_offsets",
        "row_read_err",
        "meta_read_err",
        "desc_read_err",
        "out_write_err",
        "aborted",
        "invalid_table",
        "invalid_desc"
    };
    string status_macros[10] = '{
        "ION_CPL_INDEX_RANGE",
        "ION_CPL_BAG_TOO_LONG",
        "ION_CPL_BAD_OFFSETS",
        "ION_CPL_ROW_READ_ERR",
        "ION_CPL_META_READ_ERR",
        "ION_CPL_DESC_READ_ERR",
        "ION_CPL_OUT_WRITE_ERR",
        "ION_CPL_ABORTED",
        "ION_CPL_INVALID_TABLE",
        "ION_CPL_INVALID_DESC"
    };
    bit [15:0] status_pkg[10];
    int checked = 0;
    $display("[tb_ctrl] test header: sw/ion_regs.h against ion_pkg and the specification");

    // Register addresses
    foreach (globals[index]) begin
      if (!doc_reg(globals[index].name, doc_addr, access, reset)) begin
        tb_log::fail({globals[index].name, " is missing from the specification"});
        continue;
      end
      if (header_value(
              globals[index].header
          ) != longint'(globals[index].pkg_addr) || doc_addr != int'(globals[index].pkg_addr)) begin
        tb_log::fail($sformatf(
                     "%s: header 0x%h, package 0x%h, specification 0x%h",
                     globals[index].name,
                     header_value(
                         globals[index].header
                     ),
                     globals[index].pkg_addr,
                     doc_addr
                     ));
      end
      checked++;
    end
    foreach (rings[index]) begin
      if (!doc_reg(rings[index].name, doc_addr, access, reset)) begin
        tb_log::fail({rings[index].name, " is missing from the specification"});
        continue;
      end
      if (header_value(
              rings[index].header
          ) != longint'(rings[index].pkg_addr) || doc_addr != int'(rings[index].pkg_addr)) begin
        tb_log::fail($sformatf(
                     "%s: header 0x%h, package 0x%h, specification 0x%h",
                     rings[index].name,
                     header_value(
                         rings[index].header
                     ),
                     rings[index].pkg_addr,
                     doc_addr
                     ));
      end
      checked++;
    end
    if (!doc_ring_layout(doc_path, base, stride))
      tb_log::fail("ring layout missing from the specification");
    if (header_value(
            "ION_RING_BASE"
        ) != longint'(RegRingBase) || base != int'(RegRingBase) || header_value(
            "ION_RING_STRIDE"
        ) != longint'(RegRingStride) || stride != int'(RegRingStride)) begin
      tb_log::fail($sformatf("ring base 0x%h stride 0x%h in the specification", base, stride));
    end
    if (header_value(
            "ION_RING_REG_3_PROD"
        ) != longint'(RegRingBase + 3 * RegRingStride + RingProd)) begin
      tb_log::fail("ION_RING_REG does not place ring 3's producer index");
    end

    // Reset values and identity
    void'(doc_reg("ID", doc_addr, access, reset));
    if (header_value("ION_ID_VALUE") != longint'(IdValue) || reset != int'(IdValue))
      tb_log::fail("ID value");
    void'(doc_reg("CAPS", doc_addr, access, reset));
    if (header_value("ION_CAPS_RESET") != longint'(unsigned'(reset)))
      tb_log::fail("CAPS reset value");
    void'(doc_reg("STATUS", doc_addr, access, reset));
    if (header_value("ION_STATUS_RESET") != longint'(unsigned'(reset)))
      tb_log::fail("STATUS reset value");
    void'(doc_reg("RING_WEIGHT", doc_addr, access, reset));
    if (header_value("ION_RING_WEIGHT_RESET") != longint'(unsigned'(reset)))
      tb_log::fail("RING_WEIGHT reset");
    void'(doc_reg("RING_STATUS", doc_addr, access, reset));
    if (header_value("ION_RING_STATUS_RESET") != longint'(unsigned'(reset)))
      tb_log::fail("RING_STATUS reset");

    // Memory formats
    foreach (desc_fields[index]) begin
      if (!doc_field(
              desc_fields[index], 4, value
          ) || header_value(
              desc_macros[index]
          ) != longint'(value)) begin
        tb_log::fail($sformatf(
                     "descriptor field %s at 0x%h in the specification", desc_fields[index], value
                     ));
      end
      checked++;
    end
    foreach (cpl_fields[index]) begin
      if (!doc_field(
              cpl_fields[index], 3, value
          ) || header_value(
              cpl_macros[index]
          ) != longint'(value)) begin
        tb_log::fail($sformatf(
                     "completion field %s at 0x%h in the specification", cpl_fields[index], value));
      end
      checked++;
    end
    status = '0;
    status.index_range = 1'b1;
    status_pkg[0] = 16'(status);
    status = '0;
    status.bag_too_long = 1'b1;
    status_pkg[1] = 16'(status);
    status = '0;
    status.bad_offsets = 1'b1;
    status_pkg[2] = 16'(status);
    status = '0;
    status.row_read_err = 1'b1;
    status_pkg[3] = 16'(status);
    status = '0;
    status.meta_read_err = 1'b1;
    status_pkg[4] = 16'(status);
    status = '0;
    status.desc_read_err = 1'b1;
    status_pkg[5] = 16'(status);
    status = '0;
    status.out_write_err = 1'b1;
    status_pkg[6] = 16'(status);
    status = '0;
    status.aborted = 1'b1;
    status_pkg[7] = 16'(status);
    status = '0;
    status.invalid_table = 1'b1;
    status_pkg[8] = 16'(status);
    status = '0;
    status.invalid_desc = 1'b1;
    status_pkg[9] = 16'(status);
    foreach (status_names[index]) begin
      if (!doc_field(
              status_names[index], 3, value
          ) || header_value(
              status_macros[index]
          ) != (longint'(1) << value) ||
              longint'(status_pkg[index]) != (longint'(1) << value)) begin
        tb_log::fail($sformatf(
                     "status bit %s: specification %0d, header 0x%h, package 0x%h",
                     status_names[index],
                     value,
                     header_value(
                         status_macros[index]
                     ),
                     status_pkg[index]
                     ));
      end
      checked++;
    end
    // Format fields and the CAPS reset of build Q
    if (header_value(
            "ION_STAGE_DIM_Q8"
        ) != (longint'(1) << StageDimQ8Bit) || header_value(
            "ION_TABLE_STATE_Q8"
        ) != (longint'(1) << TableStateQ8Bit) || header_value(
            "ION_CAPS_QUANT"
        ) != (longint'(1) << CapsQuantBit)) begin
      tb_log::fail($sformatf(
                   "format fields in the header: STAGE_DIM 0x%h, TABLE_STATE 0x%h, CAPS 0x%h",
                   header_value(
                       "ION_STAGE_DIM_Q8"
                   ),
                   header_value(
                       "ION_TABLE_STATE_Q8"
                   ),
                   header_value(
                       "ION_CAPS_QUANT"
                   )
                   ));
    end
    checked += 3;
    if (header_value(
            "ION_CAPS_RESET_Q"
        ) != (header_value(
            "ION_CAPS_RESET"
        ) | header_value(
            "ION_CAPS_QUANT"
        ))) begin
      tb_log::fail("ION_CAPS_RESET_Q is not the build S value with the build Q bit");
    end
    if (doc_reset_tagged("CAPS", "Q", value)) begin
      if (header_value("ION_CAPS_RESET_Q") != longint'(unsigned'(value))) begin
        tb_log::fail($sformatf(
                     "CAPS reset of build Q: specification 0x%h, header 0x%h",
                     value,
                     header_value(
                         "ION_CAPS_RESET_Q"
                     )
                     ));
      end
      checked++;
    end else if (BuildQ) begin
      tb_log::fail("the specification gives no build Q reset value of CAPS");
    end
    if (header_value(
            "ION_MODE_WEIGHTED"
        ) != longint'(ModeWeighted) || header_value(
            "ION_MODE_MAX"
        ) != longint'(ModeMax)) begin
      tb_log::fail("pooling mode codes");
    end
    $display("[tb_ctrl] header: %0d names compared", checked);
    finish_test("header", errors);
  endtask

  // Staging, commit, table state and events
  task automatic test_version_commands();
    int unsigned errors = tb_log::errors;
    ion_stage_t want;
    int stages;
    bit [31:0] bad_dims[3] = '{32'h0001_0030, 32'h0001_0044, 32'h0001_0110};
    $display("[tb_ctrl] test version_commands: staging, commit, table state and events");

    // A well-formed staging write
    write_reg(RegStageTable, 32'd5);
    write_reg(RegStageBaseLo, 32'h0001_2340);
    write_reg(RegStageBaseHi, 32'h0000_00AB);
    write_reg(RegStageRows, 32'd100_000);
    write_reg(RegStageStride, 32'd288);
    write_reg(RegStageDim, 32'h0001_0080);
    stages = vm.stages.size();
    write_reg(RegStageWrite, 32'h0);
    repeat (3) @(posedge clk);
    want = '{
        table_id: 6'd5,
        desc: '{
            reserved: '0,
            q8: 1'b0,
            valid: 1'b1,
            dim: 9'd128,
            stride: 20'd288,
            rows: 32'd100_000,
            base: 48'h00AB_0001_2340
        }
    };
    if (vm.stages.size() != stages + 1 || vm.stages[$] !== want)
      tb_log::fail("staging write not sent");

    // Malformed ones are refused
    foreach (bad_dims[index]) begin
      write_reg(RegStageDim, bad_dims[index]);
      stages = vm.stages.size();
      write_reg(RegStageWrite, 32'h1);
      repeat (3) @(posedge clk);
      if (vm.stages.size() != stages)
        tb_log::fail($sformatf("malformed dim 0x%h sent", bad_dims[index]));
      model.error[1]  = 1'b1;
      model.cause[25] = 1'b1;
    end
    write_reg(RegStageDim, 32'h0001_0080);
    write_reg(RegStageStride, 32'd200);
    stages = vm.stages.size();
    write_reg(RegStageWrite, 32'h1);
    write_reg(RegStageStride, 32'd256);
    write_reg(RegStageBaseLo, 32'h0001_2348);
    write_reg(RegStageWrite, 32'h1);
    repeat (3) @(posedge clk);
    if (vm.stages.size() != stages) tb_log::fail("short stride or unaligned base sent");

    // An invalid descriptor is staged whatever its fields
    write_reg(RegStageDim, 32'h0000_0003);
    stages = vm.stages.size();
    write_reg(RegStageWrite, 32'h1);
    repeat (3) @(posedge clk);
    if (vm.stages.size() != stages + 1 || vm.stages[$].desc.valid)
      tb_log::fail("invalid staging not sent");
    expect_reg(RegError, 32'h2, "ERROR after malformed staging");

    // Refused by the version manager
    vm.refuse_stage = 1'b1;
    write_reg(RegStageWrite, 32'h1);
    repeat (3) @(posedge clk);
    vm.refuse_stage = 1'b0;
    model.error[0]  = 1'b1;
    expect_reg(RegError, 32'h3, "ERROR after a refused staging write");
    write_reg(RegError, 32'h1);
    model.error[0] = 1'b0;
    expect_reg(RegError, 32'h2, "ERROR after clearing bit 0");

    // Commit and its refusal
    write_reg(RegCommitMaskLo, 32'h8000_0021);
    write_reg(RegCommitMaskHi, 32'h0000_4001);
    write_reg(RegCommit, 32'h0);
    repeat (3) @(posedge clk);
    if (vm.commits.size() == 0 || vm.commits[$] != 64'h0000_4001_8000_0021)
      tb_log::fail("commit mask");
    vm.commit_pending = 1'b1;
    vm.refuse_commit  = 1'b1;
    write_reg(RegCommit, 32'h0);
    repeat (3) @(posedge clk);
    vm.refuse_commit = 1'b0;
    model.error[2]   = 1'b1;
    expect_reg(RegCommitStatus, 32'h1, "COMMIT_STATUS while pending");
    expect_reg(RegStatus, 32'h5, "STATUS while a commit is pending");
    vm.commit_pending = 1'b0;
    expect_reg(RegCommitStatus, 32'h0, "COMMIT_STATUS after the commit");

    // Table state
    vm.gen[7]          = 16'h1234;
    vm.active[7].valid = 1'b1;
    vm.staged_valid[7] = 1'b1;
    write_reg(RegTableSelect, 32'd7);
    expect_reg(RegTableState, 32'h0003_1234, "TABLE_STATE of table 7");
    vm.active[7].valid = 1'b0;
    expect_reg(RegTableState, 32'h0002_1234, "TABLE_STATE of table 7 with no active descriptor");

    // Events and their cause
    write_reg(RegIrqCause, 32'hFFFF_FFFF);
    model.cause = '0;
    expect_reg(RegEventCount, 32'h0, "EVENT_COUNT empty");
    write_reg(RegEventPop, 32'h0);
    expect_reg(RegEventCount, 32'h0, "EVENT_COUNT after a pop of an empty queue");
    expect_reg(RegIrqCause, 32'h0, "IRQ_CAUSE after a pop of an empty queue");
    vm.pushes_wanted = 5;
    while (vm.pushes_wanted != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    expect_reg(RegEventCount, 32'd5, "EVENT_COUNT after five events");
    expect_reg(RegEventHead, {1'b1, 1'b0, vm.events[0].table_id, 8'b0, vm.events[0].gen},
               "EVENT_HEAD");
    expect_reg(RegStatus, 32'h6, "STATUS with events queued");
    model.cause[24] = 1'b1;
    expect_reg(RegIrqCause, 32'(model.cause), "IRQ_CAUSE after events");
    write_reg(RegIrqCause, 32'h0100_0000);
    model.cause[24] = 1'b0;
    write_reg(RegEventPop, 32'h0);
    expect_reg(RegEventCount, 32'd4, "EVENT_COUNT after a pop");
    expect_reg(RegIrqCause, 32'(model.cause), "IRQ_CAUSE after a pop alone");

    // An event entering in the cycle of a pop leaves the count but sets the cause
    fork
      write_reg(RegEventPop, 32'h0);
      begin
        while (!bus.event_pop) @(negedge clk);
        #4;
        vm.events.push_back('{table_id: 6'd9, gen: 16'h0042});
      end
    join
    repeat (3) @(posedge clk);
    expect_reg(RegEventCount, 32'd4, "EVENT_COUNT after a push with a pop");
    model.cause[24] = 1'b1;
    expect_reg(RegIrqCause, 32'(model.cause), "IRQ_CAUSE after a push with a pop");
    while (vm.events.size() != 0) write_reg(RegEventPop, 32'h0);
    expect_reg(RegStatus, 32'h4, "STATUS with the queue empty");
    write_reg(RegIrqCause, 32'hFFFF_FFFF);
    write_reg(RegError, 32'hF);
    model.cause = '0;
    model.error = '0;
    check_state("version_commands");
    finish_test("version_commands", errors);
  endtask

  // Whether a staging write is refused as malformed, from the register rules of each build
  function automatic bit stage_malformed(input bit valid, input bit q8, input int dim,
                                         input bit [47:0] base, input int stride);
    int row_bytes = q8 ? dim + ScaleBiasBytes : 2 * dim;
    if (!BuildQ && q8) return 1'b1;
    if (!valid) return 1'b0;
    return (dim % 16 != 0) || (dim < 64) || (dim > 256) || (base % 32 != 0) ||
        (stride % 32 != 0) || (stride < row_bytes);
  endfunction

  // Stage one descriptor and compare the outcome with the rules
  task automatic stage_once(input bit valid, input bit q8, input int dim, input bit [47:0] base,
                            input int stride, inout int accepted, inout int refused);
    ion_stage_t        want;
    bit                malformed = stage_malformed(valid, q8, dim, base, stride);
    int                stages;
    bit         [31:0] dim_word = {11'b0, q8, 3'b0, valid, 7'b0, 9'(dim)};
    write_reg(RegStageTable, 32'd12);
    write_reg(RegStageBaseLo, base[31:0]);
    write_reg(RegStageBaseHi, 32'(base[47:32]));
    write_reg(RegStageStride, 32'(stride));
    write_reg(RegStageDim, dim_word);
    expect_reg(RegStageDim, dim_word, "STAGE_DIM before a staging write");
    stages = vm.stages.size();
    write_reg(RegStageWrite, 32'h0);
    repeat (3) @(posedge clk);
    want = '{
        table_id: 6'd12,
        desc: '{
            reserved: '0,
            q8: BuildQ && q8,
            valid: valid,
            dim: 9'(dim),
            stride: 20'(stride),
            rows: 32'd777,
            base: base
        }
    };
    if (malformed) begin
      refused++;
      model.error[1]  = 1'b1;
      model.cause[25] = 1'b1;
      if (vm.stages.size() != stages) begin
        tb_log::fail($sformatf(
                     "staging write valid %b Q8 %b D %0d stride %0d base 0x%h sent, expected refused",
                     valid,
                     q8,
                     dim,
                     stride,
                     base
                     ));
      end
      expect_reg(RegError, 32'h2, "ERROR after a refused staging write");
      write_reg(RegError, 32'h2);
      write_reg(RegIrqCause, 32'h0200_0000);
    end else begin
      accepted++;
      if (vm.stages.size() != stages + 1 || vm.stages[$] !== want) begin
        tb_log::fail($sformatf(
                     "staging write valid %b Q8 %b D %0d stride %0d base 0x%h not sent as staged",
                     valid,
                     q8,
                     dim,
                     stride,
                     base
                     ));
      end
      expect_reg(RegError, 32'h0, "ERROR after an accepted staging write");
    end
  endtask

  // Format bit, staging refusals of each build, the active format and the build bit
  task automatic test_format();
    int unsigned        errors = tb_log::errors;
    int                 accepted = 0;
    int                 refused = 0;
    int                 limit;
    bit          [31:0] data;
    $display(
        "[tb_ctrl] test format: build %s, STAGE_DIM[20], staging rules, TABLE_STATE[18], CAPS[31]",
        BuildQ ? "Q" : "S");

    read_reg(RegCaps, data);
    if (data[CapsQuantBit] !== BuildQ)
      tb_log::fail($sformatf("CAPS 0x%h in build %s", data, BuildQ ? "Q" : "S"));
    write_reg(RegStageRows, 32'd777);

    // Every dimension and both formats at the stride limit, one row above and one below
    for (int dim = 48; dim <= 272; dim += 8) begin
      for (int format = 0; format < 2; format++) begin
        limit = (format == 1) ? dim + ScaleBiasBytes : 2 * dim;
        limit = (limit + 31) / 32 * 32;
        for (int valid = 0; valid < 2; valid++) begin
          stage_once(1'(valid), 1'(format), dim, 48'h0012_3456_7800, limit, accepted, refused);
          stage_once(1'(valid), 1'(format), dim, 48'h0012_3456_7800, limit - 32, accepted, refused);
        end
        stage_once(1'b1, 1'(format), dim, 48'h0012_3456_7800, limit + 32, accepted, refused);
        stage_once(1'b1, 1'(format), dim, 48'h0012_3456_7800, limit + 16, accepted, refused);
        stage_once(1'b1, 1'(format), dim, 48'h0012_3456_7808, limit, accepted, refused);
      end
    end

    // A Q8 stride that only a Q8 row fits
    stage_once(1'b1, 1'b1, 96, 48'h0000_0000_1000, 128, accepted, refused);
    stage_once(1'b1, 1'b0, 96, 48'h0000_0000_1000, 128, accepted, refused);
    $display("[tb_ctrl] format: %0d staging writes accepted, %0d refused", accepted, refused);
    if (accepted == 0 || refused == 0) tb_log::fail("staging rules left a side untried");

    // Format of the active descriptor
    vm.gen[9]          = 16'h0055;
    vm.active[9].valid = 1'b1;
    vm.active[9].q8    = 1'b1;
    vm.staged_valid[9] = 1'b0;
    write_reg(RegTableSelect, 32'd9);
    expect_reg(RegTableState, 32'h0001_0055 | (32'(BuildQ) << TableStateQ8Bit),
               "TABLE_STATE of a Q8 table");
    vm.active[9].q8 = 1'b0;
    expect_reg(RegTableState, 32'h0001_0055, "TABLE_STATE of a bf16 table");
    write_reg(RegTableSelect, 32'd0);
    write_reg(RegStageDim, 32'h0);

    write_reg(RegIrqCause, 32'hFFFF_FFFF);
    write_reg(RegError, 32'hF);
    model.cause = '0;
    model.error = '0;
    check_state("format");
    finish_test("format", errors);
  endtask

  // Expected ring order of weighted round robin, one entry per descriptor
  function automatic void wrr_expect(input int first_ring, input int first_weight,
                                     input int weights[NumRings], input int posted[NumRings],
                                     ref int order[$]);
    int ring = first_ring;
    int turn = first_weight;
    int left = 0;
    foreach (posted[index]) left += posted[index];
    order.delete();
    while (left > 0) begin
      if (posted[ring] > 0) begin
        for (int count = 0; count < ((turn == 0) ? 1 : turn) && posted[ring] > 0; count++) begin
          order.push_back(ring);
          posted[ring]--;
          left--;
        end
      end
      ring = (ring + 1) % NumRings;
      turn = weights[ring];
    end
  endfunction

  task automatic compare_order(input string what, ref int order[$], input int from);
    int mismatches = 0;
    if (model.fetch_rings.size() - from != order.size()) begin
      tb_log::fail($sformatf(
                   "%s: %0d descriptors fetched, %0d expected",
                   what,
                   model.fetch_rings.size() - from,
                   order.size()
                   ));
    end
    foreach (order[index]) begin
      if (from + index < model.fetch_rings.size() && model.fetch_rings[from+index] != order[index]) begin
        if (mismatches++ < 3) begin
          tb_log::fail($sformatf(
                       "%s: descriptor %0d came from ring %0d, expected ring %0d",
                       what,
                       index,
                       model.fetch_rings[from+index],
                       order[index]
                       ));
        end
      end
    end
  endtask

  task automatic setup_all_rings(input int size_log);
    for (int ring = 0; ring < NumRings; ring++) begin
      setup_ring(ring, 48'h0010_0000_0F00 + 48'(ring) * 48'h1_0000, size_log,
                 48'h0020_0000_0000 + 48'(ring) * 48'h1_0000, 1);
    end
  endtask

  // Weights and fairness of the round robin, and a reweight
  task automatic test_round_robin();
    int unsigned errors = tb_log::errors;
    int weights[NumRings];
    int posted[NumRings];
    int order[$];
    int from;
    int first;
    $display("[tb_ctrl] test round_robin: exact fetch order under weights and a reweight");
    random_tables();
    setup_all_rings(6);
    mem.ar_ready_rate = 0;
    for (int ring = 0; ring < NumRings; ring++) begin
      weights[ring] = (ring == 5) ? 0 : $urandom_range(15, 1);
      posted[ring]  = ((weights[ring] == 0) ? 1 : weights[ring]) * 3;
      write_reg(ring_reg(ring, RingWeight), 32'(weights[ring]));
      post(ring, posted[ring], 10);
    end
    from = model.fetch_rings.size();
    for (int ring = 0; ring < NumRings; ring++) write_reg(ring_reg(ring, RingCtrl), 32'h1);
    repeat (20) @(posedge clk);
    mem.ar_ready_rate = 80;
    wait_quiet();
    wrr_expect(0, weights[0], weights, posted, order);
    compare_order("first weights", order, from);
    $display("[tb_ctrl] round_robin: %0d descriptors in the expected order", order.size());

    // New weights take effect at each ring's next turn
    mem.ar_ready_rate = 0;
    first = weights[0];
    for (int ring = 0; ring < NumRings; ring++) begin
      posted[ring] = $urandom_range(30, 5);
      post(ring, posted[ring], 10);
    end
    from = model.fetch_rings.size();
    for (int ring = 0; ring < NumRings; ring++) begin
      weights[ring] = $urandom_range(15);
      write_reg(ring_reg(ring, RingWeight), 32'(weights[ring]));
    end
    repeat (10) @(posedge clk);
    mem.ar_ready_rate = 80;
    wait_quiet();
    wrr_expect(0, first, weights, posted, order);
    compare_order("after reweight", order, from);
    check_state("round_robin");
    finish_test("round_robin", errors);
  endtask

  // Pause, drain and abort of ring 0 while its descriptors fill the queue
  task automatic test_ring_control();
    int unsigned errors = tb_log::errors;
    int done_before[NumRings];
    int queued;
    string actions[3] = '{"pause", "drain", "abort"};
    $display("[tb_ctrl] test ring_control: pause, drain and abort with descriptors queued");
    write_reg(ring_reg(0, RingWeight), 32'd4);
    for (int action = 0; action < 3; action++) begin
      // Fill the queue from ring 0 while admission stalls
      vm.ready_rate = 0;
      mem.ar_ready_rate = 0;
      post(0, 40, 5);
      mem.ar_ready_rate = 80;
      while (model.fetch_order.size() < 4) @(posedge clk);
      for (int ring = 1; ring < NumRings; ring++) post(ring, 30, 5);
      queued = 0;
      foreach (model.fetch_order[index]) if (model.fetch_order[index].ring == 0) queued++;
      if (queued < 4) tb_log::fail($sformatf("only %0d descriptors of ring 0 queued", queued));
      write_reg(RegIrqCause, 32'h0000_0100);
      model.cause[8] = 1'b0;
      write_reg(RegIrqEnable, 32'h0000_0100);
      write_reg(ring_reg(0, RingCtrl), 32'h1 | (32'h2 << action));
      watch_ring  = 0;
      watch_drain = (action != 0);
      for (int ring = 0; ring < NumRings; ring++) done_before[ring] = model.completed[ring];
      repeat (20) @(posedge clk);
      vm.ready_rate = 70;

      // The other rings finish their work while ring 0 stays stopped
      wait_quiet();
      for (int ring = 1; ring < NumRings; ring++) begin
        if (model.completed[ring] - done_before[ring] != 30) begin
          tb_log::fail($sformatf(
                       "%s: ring %0d completed %0d of 30",
                       actions[action],
                       ring,
                       model.completed[ring] - done_before[ring]
                       ));
        end
      end
      if (model.completed[0] - done_before[0] < queued) tb_log::fail("queued descriptors lost");
      if (model.cons[0] == model.prod[0]) tb_log::fail("ring 0 fetched everything while stopped");
      if (action != 0 && (watch_drain || !bus.irq)) tb_log::fail("drain cause not set once idle");
      check_state(actions[action]);
      write_reg(RegIrqEnable, 32'h0);

      // Resume and finish the ring
      write_reg(ring_reg(0, RingCtrl), 32'h1);
      wait_quiet();
      if (model.cons[0] != model.prod[0]) tb_log::fail("ring 0 did not resume");
    end
    check_state("ring_control");
    finish_test("ring_control", errors);
  endtask

  // A descriptor read error halts one ring
  task automatic test_desc_error();
    int unsigned errors = tb_log::errors;
    bit [47:0] addr;
    int seq;
    $display("[tb_ctrl] test desc_error: SLVERR and DECERR on ring 2's descriptors");
    write_reg(RegIrqCause, 32'hFFFF_FFFF);
    model.cause = '0;
    seq = model.prod[2] + 3;
    addr = model.desc_base[2] + 48'((seq % (1 << model.size_log[2])) * 64);
    mem.errors[addr[47:5]+43'd1] = RespSlvErr;
    post(2, 12, 0);
    for (int ring = 0; ring < NumRings; ring++) if (ring != 2) post(ring, 10, 0);
    wait_quiet();
    if (!model.halted[2] || model.cons[2] == model.prod[2]) tb_log::fail("ring 2 did not halt");
    check_state("halted");
    mem.errors.delete();

    // Clear the halt and see the ring finish, then fail a first beat
    write_reg(ring_reg(2, RingStatus), 32'h4);
    wait_quiet();
    if (model.cons[2] != model.prod[2]) tb_log::fail("ring 2 did not resume");
    addr = model.desc_base[2] + 48'(((model.prod[2]) % (1 << model.size_log[2])) * 64);
    mem.errors[addr[47:5]] = RespDecErr;
    post(2, 3, 0);
    wait_quiet();
    mem.errors.delete();
    write_reg(ring_reg(2, RingStatus), 32'h3C);
    wait_quiet();
    check_state("desc_error");
    finish_test("desc_error", errors);
  endtask

  // Rebase and resize refusal
  task automatic test_rebase();
    int unsigned errors = tb_log::errors;
    $display("[tb_ctrl] test rebase: refused while enabled or busy, accepted when idle");
    write_reg(RegIrqCause, 32'hFFFF_FFFF);
    model.cause = '0;
    write_reg(ring_reg(5, RingDescLo), 32'h0000_4000);
    expect_reg(ring_reg(5, RingDescLo), 32'(model.desc_base[5][31:0]), "RING_DESC_LO refused");
    jobs.hold_completions = 1'b1;
    post(5, 2, 0);
    while (model.completed[5] + int'(jobs.running.size()) < model.fetched[5] ||
           model.fetched[5] != model.cons[5] || model.cons[5] != model.prod[5])
      @(posedge clk);
    write_reg(ring_reg(5, RingCtrl), 32'h0);
    repeat (20) @(posedge clk);
    write_reg(ring_reg(5, RingSize), 32'd3);
    expect_reg(ring_reg(5, RingSize), 32'(model.size_log[5]), "RING_SIZE refused while busy");
    check_state("rebase refused");
    jobs.hold_completions = 1'b0;
    wait_quiet();
    write_reg(ring_reg(5, RingSize), 32'd3);
    write_reg(ring_reg(5, RingCplLo), 32'h0000_8020);
    expect_reg(ring_reg(5, RingSize), 32'd3, "RING_SIZE accepted");
    expect_reg(ring_reg(5, RingProd), 32'd0, "RING_PROD after rebase");
    expect_reg(ring_reg(5, RingCons), 32'd0, "RING_CONS after rebase");
    expect_reg(ring_reg(5, RingCplIdx), 32'd0, "RING_CPL_IDX after rebase");
    write_reg(ring_reg(5, RingStatus), 32'h20);
    write_reg(RegError, 32'h8);
    write_reg(ring_reg(5, RingCtrl), 32'h1);
    repeat (3) begin
      post(5, 8, 0);
      wait_quiet();
    end
    check_state("rebase");
    finish_test("rebase", errors);
  endtask

  // Random traffic, small rings that wrap, ring changes and completion errors
  task automatic test_random(input int rounds);
    int unsigned errors = tb_log::errors;
    int ring;
    int room;
    $display("[tb_ctrl] test random: %0d rounds of traffic with ring changes", rounds);
    jobs.err_rate = 3;
    for (int round = 0; round < rounds; round++) begin
      host.ready_rate  = $urandom_range(100, 30);
      mem.latency_max  = $urandom_range(300, 10);
      vm.ready_rate    = $urandom_range(100, 20);
      jobs.ready_rate  = $urandom_range(100, 20);
      jobs.latency_max = $urandom_range(200, 5);
      repeat (8) begin
        ring = $urandom_range(NumRings - 1);
        room = (1 << model.size_log[ring]) - int'(16'(model.prod[ring] - model.cpl_idx[ring]));
        if (room > 0) post(ring, $urandom_range(room, 1), 10);
        unique case ($urandom_range(
            5
        ))
          0: write_reg(ring_reg(ring, RingCtrl), 32'h3);
          1: write_reg(ring_reg(ring, RingCtrl), 32'h5);
          2: write_reg(ring_reg(ring, RingWeight), 32'($urandom_range(15)));
          default: write_reg(ring_reg(ring, RingCtrl), 32'h1);
        endcase
        repeat ($urandom_range(200)) @(posedge clk);
      end
      for (int index = 0; index < NumRings; index++) begin
        write_reg(ring_reg(index, RingCtrl), 32'h1);
        if (model.halted[index]) write_reg(ring_reg(index, RingStatus), 32'h4);
      end
      wait_quiet();
      for (int index = 0; index < NumRings; index++) begin
        if (model.halted[index]) write_reg(ring_reg(index, RingStatus), 32'h4);
      end
      wait_quiet();
      check_state($sformatf("random round %0d", round));
    end
    jobs.err_rate = 0;
    finish_test("random", errors);
  endtask

  // Reset in mid-traffic, then the first access after it
  task automatic test_reset_traffic();
    int unsigned errors = tb_log::errors;
    bit [31:0] data;
    bit [1:0] resp;
    int unsigned start;
    $display("[tb_ctrl] test reset_traffic: reset with descriptors and jobs in flight");

    // Hold completions so that jobs pile up behind the reads, on rings that may all fetch
    for (int ring = 0; ring < NumRings; ring++) begin
      if (model.halted[ring]) write_reg(ring_reg(ring, RingStatus), 32'h4);
    end
    jobs.hold_completions = 1'b1;
    for (int ring = 0; ring < NumRings; ring++) post(ring, 6, 0);
    start = tb_log::cycle;
    while ((jobs.running.size() < 4 || mem.reads.size() == 0) && tb_log::cycle - start < QuietLimit)
      @(posedge clk);
    if (jobs.running.size() < 4 || mem.reads.size() == 0) begin
      tb_log::fail($sformatf(
                   "reset_traffic: %0d jobs running and %0d reads outstanding before the reset",
                   jobs.running.size(),
                   mem.reads.size()
                   ));
    end
    apply_reset(4);
    jobs.hold_completions = 1'b0;
    host.read(ring_reg(1, RingStatus), data, resp);
    if (data !== 32'h1 || resp != RespOkay)
      tb_log::fail($sformatf("RING_STATUS 0x%h after reset", data));
    repeat (50) @(posedge clk);
    expect_reg(RegStatus, 32'h4, "STATUS after reset in mid-traffic");
    check_state("reset_traffic");
    finish_test("reset_traffic", errors);
  endtask

  // Ring a doorbell and drain at once, so the read that the doorbell began is still issued
  task automatic race_drain(input int ring, input bit [31:0] next_ctrl);
    bit          [47:0] addr;
    bit          [31:0] cause;
    bit                 reached;
    int                 host_rate;
    int                 host_wait;
    int unsigned        start;
    addr = model.desc_base[ring] + 48'((model.prod[ring] % (1 << model.size_log[ring])) * 64);
    host_rate = host.ready_rate;
    host_wait = host.max_wait;
    mem.ar_ready_rate = 0;
    host.ready_rate = 100;
    host.max_wait = 0;
    post(ring, 1, 0);
    write_reg(ring_reg(ring, RingCtrl), 32'h5);
    host.ready_rate = host_rate;
    host.max_wait = host_wait;

    // Hold the read on the address channel and see that the ring is not done
    reached = 1'b0;
    repeat (20) begin
      @(posedge clk);
      if (bus.desc_ar_valid && bus.desc_ar.addr == addr) reached = 1'b1;
    end
    if (!reached) tb_log::fail($sformatf("ring %0d read did not start before the drain", ring));
    read_reg(RegIrqCause, cause);
    if (cause[8+ring] !== model.cause[8+ring]) begin
      tb_log::fail($sformatf(
                   "ring %0d drain cause %b with its read held, expected %b",
                   ring,
                   cause[8+ring],
                   model.cause[8+ring]
                   ));
    end

    // Change the ring's control before the job can complete
    jobs.hold_completions = 1'b1;
    write_reg(ring_reg(ring, RingCtrl), next_ctrl);
    mem.ar_ready_rate = 80;
    start = tb_log::cycle;
    while (jobs.running.size() == 0 && tb_log::cycle - start < QuietLimit) @(posedge clk);
    if (jobs.running.size() == 0) tb_log::fail($sformatf("ring %0d job never admitted", ring));
    repeat (10) @(posedge clk);
    read_reg(RegIrqCause, cause);
    if (cause[8+ring] !== model.cause[8+ring]) begin
      tb_log::fail($sformatf(
                   "ring %0d drain cause %b with its job admitted, expected %b",
                   ring,
                   cause[8+ring],
                   model.cause[8+ring]
                   ));
    end
    jobs.hold_completions = 1'b0;
    wait_quiet();
  endtask

  // Drain that lands just after a doorbell on an idle ring
  task automatic test_drain_race();
    int unsigned errors = tb_log::errors;
    int ring = 4;
    $display("[tb_ctrl] test drain_race: drain written while a doorbell's read starts");
    setup_ring(ring, 48'h0030_0000_0000, 4, 48'h0040_0000_0000, 1);
    write_reg(ring_reg(ring, RingCtrl), 32'h1);
    write_reg(RegIrqCause, 32'hFFFF_FFFF);
    model.cause = '0;

    // Pause before the job completes, so the ring is never idle while draining
    race_drain(ring, 32'h3);
    check_state("drain_race paused");
    if (model.cause[8+ring]) tb_log::fail("model sets the drain cause of a ring never drained");
    write_reg(ring_reg(ring, RingCtrl), 32'h1);
    wait_quiet();

    // Keep draining, so the cause is set once the job completes
    race_drain(ring, 32'h5);
    check_state("drain_race drained");
    if (!model.cause[8+ring]) tb_log::fail("model misses the drain cause of a drained ring");
    write_reg(ring_reg(ring, RingCtrl), 32'h1);
    wait_quiet();
    check_state("drain_race");
    finish_test("drain_race", errors);
  endtask

  // Test sequence
  initial begin
    int seed_rounds;
    if (!$value$plusargs("doc=%s", doc_path)) doc_path = "doc/interface.rst";
    if (!$value$plusargs("rounds=%d", seed_rounds)) seed_rounds = 6;
    host  = new(bus);
    mem   = new(bus);
    vm    = new(bus);
    jobs  = new(bus);
    model = new(bus);
    host.model = model;
    mem.model  = model;
    vm.model   = model;
    jobs.model = model;
    jobs.vm    = vm;
    model.vm   = vm;
    model.mem  = mem;
    list_registers();
    if (doc_load(doc_path) <= 0) begin
      tb_log::fail($sformatf("cannot read the specification at %s", doc_path));
    end

    test_reset_access();
    test_registers();
    test_header();
    test_version_commands();
    test_format();
    test_round_robin();
    test_ring_control();
    test_desc_error();
    test_rebase();
    test_random(seed_rounds);
    test_reset_traffic();
    test_drain_race();

    $display("[tb_ctrl] %0d jobs checked, %0d drain interrupts checked", model.checked_jobs,
             irq_checks);
    if (model.checked_jobs < 500) tb_log::fail("too few jobs checked");
    $display("[tb_ctrl] build %s: %0d jobs admitted on Q8 table versions", BuildQ ? "Q" : "S",
             model.q8_jobs);
    if (BuildQ && model.q8_jobs == 0) tb_log::fail("no job admitted on a Q8 table in build Q");
    if (!BuildQ && model.q8_jobs != 0) tb_log::fail("job admitted with the Q8 format in build S");
    if (tb_log::errors != 0 && failed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
