// PQ retrieval engine top-level testbench

module tb_ion_pq_top;

  import ion_pkg::ion_axi_req_t;
  import ion_pkg::ion_axi_rsp_t;
  import ion_pkg::ion_lite_req_t;
  import ion_pkg::ion_lite_rsp_t;
  import ion_pq_env_pkg::*;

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

  // The block takes the gather engine's wider structs, so that both benches share their
  // memory model and register driver; its 4-bit IDs sit in the low bits of the 5-bit field
  ion_pq_top #(
    .axi_req_t(ion_axi_req_t),
    .axi_rsp_t(ion_axi_rsp_t),
    .lite_req_t(ion_lite_req_t),
    .lite_rsp_t(ion_lite_rsp_t)
  ) dut (
    .clk(clk),
    .rst_n(sys.rst_n),
    .reg_req_i(reg_if.req),
    .reg_rsp_o(reg_if.rsp),
    .mem_req_o(mem_if.req),
    .mem_rsp_i(mem_if.rsp),
    .irq_o(reg_if.irq)
  );

  assign sys.accum_take = 1'b0;
  assign sys.accum_hazard = 1'b0;

  // Clock and cycle count
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // Run the test
  ion_pq_env env;
  bit env_built;

  // Assert reset one time unit in, so that every flop sees a falling edge even when the
  // design starts from random values
  initial begin
    sys.rst_n = 1;
    sys.cycle = 0;
    env_built = 0;
    reg_if.req = '0;
    mem_if.rsp = '0;
    env = new(sys, mem_if, reg_if);
    env_built = 1;
    #1 sys.rst_n = 0;
    env.run();
    if (ion_tb_pkg::ion_log::errors != 0) $fatal(1, "%0d errors", ion_tb_pkg::ion_log::errors);
    $finish;
  end

  // Cycle watchdog, separate from any wall-clock limit
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1_000_000;
  end

  always @(posedge clk) begin
    if (sys.cycle > max_cycles) begin
      if (env_built) $display("watchdog: %s", env.sb.state());
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
    end
  end

  // Watch, then step the memory on every edge
  always @(posedge clk) begin
    if (env_built) begin
      env.sb.irq_line = reg_if.irq;
      env.axi.monitor();
      env.axi.step();
    end
  end

  // Handshake rules of the manager port; each antecedent samples rst_n too, because reset
  // rises just after an edge and disable iff sees its new value at that edge
  ion_pq_ar_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    mem_if.req.ar_valid && !mem_if.rsp.ar_ready |=> mem_if.req.ar_valid && $stable(mem_if.req.ar))
  else $error("AR changed before it was accepted");

  ion_pq_aw_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    mem_if.req.aw_valid && !mem_if.rsp.aw_ready |=> mem_if.req.aw_valid && $stable(mem_if.req.aw))
  else $error("AW changed before it was accepted");

  ion_pq_w_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    mem_if.req.w_valid && !mem_if.rsp.w_ready |=> mem_if.req.w_valid && $stable(mem_if.req.w))
  else $error("W changed before it was accepted");

  // RREADY is high whenever the block is out of reset, from the first cycle on
  logic out_of_reset;

  always @(posedge clk or negedge sys.rst_n) begin
    if (!sys.rst_n) out_of_reset <= 0;
    else out_of_reset <= 1;
  end

  ion_pq_rready_high :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    sys.rst_n && out_of_reset |-> mem_if.req.r_ready)
  else $error("RREADY low out of reset");

  // Handshake rules of the register port
  ion_pq_lite_b_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    reg_if.rsp.b_valid && !reg_if.req.b_ready |=> reg_if.rsp.b_valid && $stable(reg_if.rsp.b_resp))
  else $error("register B changed before it was accepted");

  ion_pq_lite_r_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    reg_if.rsp.r_valid && !reg_if.req.r_ready |=> reg_if.rsp.r_valid && $stable(reg_if.rsp.r))
  else $error("register R changed before it was accepted");

  // Every valid and ready output and the interrupt low in reset
  ion_pq_quiet_in_reset :
  assert property (@(posedge clk)
    !sys.rst_n |-> !(mem_if.req.ar_valid || mem_if.req.aw_valid || mem_if.req.w_valid ||
                     mem_if.req.r_ready || mem_if.req.b_ready || reg_if.rsp.aw_ready ||
                     reg_if.rsp.w_ready || reg_if.rsp.b_valid || reg_if.rsp.ar_ready ||
                     reg_if.rsp.r_valid || reg_if.irq))
  else $error("a valid or ready output or the interrupt is high in reset");

endmodule
