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

`ifdef ION_NETLIST
  // A netlist has no type parameter and keeps the default structs, so its ports are mapped
  // to the bench's wider structs field by field below
  ion_pq_pkg::pq_lite_req_t net_reg_req;
  ion_pq_pkg::pq_lite_rsp_t net_reg_rsp;
  ion_pq_pkg::pq_axi_req_t net_mem_req;
  ion_pq_pkg::pq_axi_rsp_t net_mem_rsp;

  ion_pq_top dut (
    .clk(clk),
    .rst_n(sys.rst_n),
    .reg_req_i(net_reg_req),
    .reg_rsp_o(net_reg_rsp),
    .mem_req_o(net_mem_req),
    .mem_rsp_i(net_mem_rsp),
    .irq_o(reg_if.irq)
  );

  typedef logic [ion_pkg::IdWidth-1:0] bench_id_t;
  localparam int unsigned NetIdWidth = ion_pq_pkg::IdWidth;
  localparam int unsigned NetRegAddrWidth = $bits(net_reg_req.aw.addr);

  // Widen an address channel, with the 4-bit ID in the low bits as the RTL places it
  function automatic ion_pkg::ion_axi_ax_t widen_ax(ion_pq_pkg::pq_axi_ax_t ax);
    widen_ax.id = bench_id_t'(ax.id);
    widen_ax.addr = ax.addr;
    widen_ax.len = ax.len;
    widen_ax.size = ax.size;
    widen_ax.burst = ax.burst;
    widen_ax.lock = ax.lock;
    widen_ax.cache = ax.cache;
    widen_ax.prot = ax.prot;
    widen_ax.qos = ax.qos;
  endfunction

  // Map the register port
  always_comb begin
    net_reg_req.aw.addr = reg_if.req.aw.addr[NetRegAddrWidth-1:0];
    net_reg_req.aw.prot = reg_if.req.aw.prot;
    net_reg_req.aw_valid = reg_if.req.aw_valid;
    net_reg_req.w.data = reg_if.req.w.data;
    net_reg_req.w.strb = reg_if.req.w.strb;
    net_reg_req.w_valid = reg_if.req.w_valid;
    net_reg_req.b_ready = reg_if.req.b_ready;
    net_reg_req.ar.addr = reg_if.req.ar.addr[NetRegAddrWidth-1:0];
    net_reg_req.ar.prot = reg_if.req.ar.prot;
    net_reg_req.ar_valid = reg_if.req.ar_valid;
    net_reg_req.r_ready = reg_if.req.r_ready;
  end

  always_comb begin
    reg_if.rsp.aw_ready = net_reg_rsp.aw_ready;
    reg_if.rsp.w_ready = net_reg_rsp.w_ready;
    reg_if.rsp.b_resp = net_reg_rsp.b_resp;
    reg_if.rsp.b_valid = net_reg_rsp.b_valid;
    reg_if.rsp.ar_ready = net_reg_rsp.ar_ready;
    reg_if.rsp.r.data = net_reg_rsp.r.data;
    reg_if.rsp.r.resp = net_reg_rsp.r.resp;
    reg_if.rsp.r_valid = net_reg_rsp.r_valid;
  end

  // Map the memory port
  always_comb begin
    mem_if.req.aw = widen_ax(net_mem_req.aw);
    mem_if.req.aw_valid = net_mem_req.aw_valid;
    mem_if.req.w.data = net_mem_req.w.data;
    mem_if.req.w.strb = net_mem_req.w.strb;
    mem_if.req.w.last = net_mem_req.w.last;
    mem_if.req.w_valid = net_mem_req.w_valid;
    mem_if.req.b_ready = net_mem_req.b_ready;
    mem_if.req.ar = widen_ax(net_mem_req.ar);
    mem_if.req.ar_valid = net_mem_req.ar_valid;
    mem_if.req.r_ready = net_mem_req.r_ready;
  end

  always_comb begin
    net_mem_rsp.aw_ready = mem_if.rsp.aw_ready;
    net_mem_rsp.ar_ready = mem_if.rsp.ar_ready;
    net_mem_rsp.w_ready = mem_if.rsp.w_ready;
    net_mem_rsp.b_valid = mem_if.rsp.b_valid;
    net_mem_rsp.b.id = mem_if.rsp.b.id[NetIdWidth-1:0];
    net_mem_rsp.b.resp = mem_if.rsp.b.resp;
    net_mem_rsp.r_valid = mem_if.rsp.r_valid;
    net_mem_rsp.r.id = mem_if.rsp.r.id[NetIdWidth-1:0];
    net_mem_rsp.r.data = mem_if.rsp.r.data;
    net_mem_rsp.r.resp = mem_if.rsp.r.resp;
    net_mem_rsp.r.last = mem_if.rsp.r.last;
  end

  // The mapping drops the upper register address bits and the upper ID bit, so the bench
  // must never set them
  ion_pq_net_reg_addr :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    (reg_if.req.aw_valid |-> reg_if.req.aw.addr[15:NetRegAddrWidth] == '0) and
    (reg_if.req.ar_valid |-> reg_if.req.ar.addr[15:NetRegAddrWidth] == '0))
  else $error("register address past the netlist's 12 bits");

  ion_pq_net_rsp_id :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    (mem_if.rsp.r_valid |-> mem_if.rsp.r.id[ion_pkg::IdWidth-1:NetIdWidth] == '0) and
    (mem_if.rsp.b_valid |-> mem_if.rsp.b.id[ion_pkg::IdWidth-1:NetIdWidth] == '0))
  else $error("response ID past the netlist's 4 bits");
`else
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
`endif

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
