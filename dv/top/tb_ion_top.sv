// Ionia-EMB top-level testbench

module tb_ion_top;

  import ion_pkg::*;
  import ion_env_pkg::*;

  logic clk;
  longint unsigned max_cycles;

  ion_sys_if sys (.clk(clk));
  ion_mem_if mem_if (
    .clk(clk),
    .rst_n(sys.rst_n)
  );
  ion_reg_if reg_if (
    .clk(clk),
    .rst_n(sys.rst_n)
  );

  // Build S or build Q; build S keeps the top's default, because a netlist has no parameter,
  // and the netlist of build Q is taken by the name of its own top (ION_NETLIST)
`ifdef ION_BUILD_Q
  localparam ion_cfg_t Cfg = IonCfgQ;
`ifdef ION_NETLIST
`define ION_TOP ion_top_q
`define ION_TOP_PARAMS
`else
`define ION_TOP ion_top
`define ION_TOP_PARAMS #(.Cfg(IonCfgQ))
`endif
`else
  localparam ion_cfg_t Cfg = IonCfgS;
`define ION_TOP ion_top
`define ION_TOP_PARAMS
`endif

  `ION_TOP `ION_TOP_PARAMS dut (
    .clk(clk),
    .rst_n(sys.rst_n),
    .reg_req_i(reg_if.req),
    .reg_rsp_o(reg_if.rsp),
    .mem_req_o(mem_if.req),
    .mem_rsp_i(mem_if.rsp),
    .irq_o(reg_if.irq)
  );

  ion_cov cov (
    .clk(clk),
    .rst_n(sys.rst_n),
    .mem_req(mem_if.req),
    .mem_rsp(mem_if.rsp),
    .reg_req(reg_if.req),
    .reg_rsp(reg_if.rsp),
    .irq(reg_if.irq)
  );

  // The Q8 points watch the design's units, which a netlist does not have
`ifdef ION_BUILD_Q
`ifndef ION_NETLIST
  ion_cov_q cov_q (.clk(clk), .rst_n(sys.rst_n));
`endif
`endif

  // Probe the accumulator's input handshake and hazard wait, for the rate figure and the
  // revisit tests. These are the only references into the design, and a netlist has no such
  // hierarchy, so the gate-level file list leaves them out.
`ifdef ION_ACCUM_PROBE
  localparam bit Probes = 1'b1;
  assign sys.accum_take = dut.u_accum.grp_valid_i && dut.u_accum.grp_ready_o &&
                          dut.u_accum.grp_i.tok.kind == TokRow;
  assign sys.accum_hazard = dut.u_accum.entry_valid && dut.u_accum.hazard;
`else
  localparam bit Probes = 1'b0;
  assign sys.accum_take = 1'b0;
  assign sys.accum_hazard = 1'b0;
`endif

  // Clock and cycle count
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // Cycle watchdog, separate from any wall-clock limit
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
  end

  always @(posedge clk) begin
    if (sys.cycle > max_cycles) $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // Run the test; the memory runs in a process of its own, so a test may end its own threads
  ion_env env;
  bit env_built;

  // Assert reset one time unit in, so that every flop sees a falling edge even when the
  // design starts from random values
  initial begin
    sys.rst_n = 1;
    sys.cycle = 0;
    env_built = 0;
    reg_if.req = '0;
    mem_if.rsp = '0;
    env = new(sys, mem_if, reg_if, Cfg.quant, Probes);
    env_built = 1;
    #1 sys.rst_n = 0;
    env.run();
    $finish;
  end

  // Step the memory on every edge
  always @(posedge clk) begin
    if (env_built) env.axi.step();
  end

  // Handshake rules of the manager port; each antecedent samples rst_n too, because reset
  // rises just after an edge and disable iff sees its new value at that edge
  ion_ar_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    mem_if.req.ar_valid && !mem_if.rsp.ar_ready |=> mem_if.req.ar_valid && $stable(mem_if.req.ar))
  else $error("AR changed before it was accepted");

  ion_aw_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    mem_if.req.aw_valid && !mem_if.rsp.aw_ready |=> mem_if.req.aw_valid && $stable(mem_if.req.aw))
  else $error("AW changed before it was accepted");

  ion_w_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    mem_if.req.w_valid && !mem_if.rsp.w_ready |=> mem_if.req.w_valid && $stable(mem_if.req.w))
  else $error("W changed before it was accepted");

  // The first cycle after reset is checked in top-reset-ready, the rest in every test
  logic out_of_reset;
  bit first_cycle_check;

  initial first_cycle_check = $test$plusargs("first_cycle_ready");

  always @(posedge clk or negedge sys.rst_n) begin
    if (!sys.rst_n) out_of_reset <= 0;
    else out_of_reset <= 1;
  end

  ion_ready_high :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    sys.rst_n && out_of_reset |-> mem_if.req.r_ready && mem_if.req.b_ready)
  else $error("RREADY or BREADY low out of reset");

  // Every ready output rises one cycle after rst_n rises
  ion_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    sys.rst_n && !out_of_reset && first_cycle_check |-> !mem_if.req.r_ready && !mem_if.req.b_ready)
  else $error("RREADY or BREADY high in the first cycle after reset");

  // Handshake rules of the register port
  ion_lite_b_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    reg_if.rsp.b_valid && !reg_if.req.b_ready |=> reg_if.rsp.b_valid && $stable(reg_if.rsp.b_resp))
  else $error("register B changed before it was accepted");

  ion_lite_r_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    reg_if.rsp.r_valid && !reg_if.req.r_ready |=> reg_if.rsp.r_valid && $stable(reg_if.rsp.r))
  else $error("register R changed before it was accepted");

  // Every valid and ready output low in reset
  ion_quiet_in_reset :
  assert property (@(posedge clk)
    !sys.rst_n |-> !(mem_if.req.ar_valid || mem_if.req.aw_valid || mem_if.req.w_valid ||
                     mem_if.req.r_ready || mem_if.req.b_ready || reg_if.rsp.aw_ready ||
                     reg_if.rsp.w_ready || reg_if.rsp.b_valid || reg_if.rsp.ar_ready ||
                     reg_if.rsp.r_valid))
  else $error("a valid or ready output is high in reset");

endmodule
