// Reset from unknown state

module tb_ion_gate_reset;

`ifdef ION_PQ
  typedef ion_pq_pkg::pq_lite_req_t lite_req_t;
  typedef ion_pq_pkg::pq_lite_rsp_t lite_rsp_t;
  typedef ion_pq_pkg::pq_axi_req_t axi_req_t;
  typedef ion_pq_pkg::pq_axi_rsp_t axi_rsp_t;
`else
  typedef ion_pkg::ion_lite_req_t lite_req_t;
  typedef ion_pkg::ion_lite_rsp_t lite_rsp_t;
  typedef ion_pkg::ion_axi_req_t axi_req_t;
  typedef ion_pkg::ion_axi_rsp_t axi_rsp_t;
`endif

  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 256;

  logic        clk;
  logic        rst_n;
  lite_req_t   reg_req;
  lite_rsp_t   reg_rsp;
  axi_req_t    mem_req;
  axi_rsp_t    mem_rsp;
  logic        irq;

  int unsigned cycle;
  int unsigned failures;
  int unsigned checks;
  bit          in_reset;
  bit          checking;
  int unsigned run_cycle;

  // Top of build S, build Q or the PQ retrieval engine
`ifdef ION_PQ
  ion_pq_top dut (
`elsif ION_BUILD_Q
  ion_top_q dut (
`else
  ion_top dut (
`endif
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .irq_o    (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check one control output
  task automatic check_known(string name, logic value, bit must_be_low);
    checks++;
    if ($isunknown(value)) begin
      failures++;
      $error("cycle %0d: %s is %b", cycle, name, value);
    end else if (must_be_low && value !== 1'b0) begin
      failures++;
      $error("cycle %0d: %s is high %s", cycle, name, in_reset ? "in reset" : "while idle");
    end
  endtask

  // Check a level that the port rules require
  task automatic check_level(string name, logic value, logic expected, string rule);
    checks++;
    if (value !== expected) begin
      failures++;
      $error("cycle %0d: %s is %b, must be %b %s", cycle, name, value, expected, rule);
    end
  endtask

`ifdef ION_PQ
  // Check every control output between clock edges
  // Every valid, ready and the interrupt are low in reset. After it, with the ring
  // disabled, IRQ_ENABLE zero and no request, every valid and the interrupt stay low.
  // Reset rises just after an edge, so the first cycle after reset ends at the next edge
  // and RREADY must be high from there on.
  always @(negedge clk) begin
    if (checking) begin
      check_known("reg_rsp_o.aw_ready", reg_rsp.aw_ready, in_reset);
      check_known("reg_rsp_o.w_ready", reg_rsp.w_ready, in_reset);
      check_known("reg_rsp_o.b_valid", reg_rsp.b_valid, 1'b1);
      check_known("reg_rsp_o.ar_ready", reg_rsp.ar_ready, in_reset);
      check_known("reg_rsp_o.r_valid", reg_rsp.r_valid, 1'b1);
      check_known("mem_req_o.aw_valid", mem_req.aw_valid, 1'b1);
      check_known("mem_req_o.w_valid", mem_req.w_valid, 1'b1);
      check_known("mem_req_o.b_ready", mem_req.b_ready, in_reset);
      check_known("mem_req_o.ar_valid", mem_req.ar_valid, 1'b1);
      check_known("mem_req_o.r_ready", mem_req.r_ready, in_reset);
      check_known("irq_o", irq, 1'b1);
      if (!in_reset && run_cycle >= 1) begin
        check_level("mem_req_o.r_ready", mem_req.r_ready, 1'b1,
                    "from the second cycle after reset");
      end
    end
  end
`else
  // Check every control output between clock edges
  always @(negedge clk) begin
    if (checking) begin
      check_known("reg_rsp_o.aw_ready", reg_rsp.aw_ready, 1'b0);
      check_known("reg_rsp_o.w_ready", reg_rsp.w_ready, 1'b0);
      check_known("reg_rsp_o.b_valid", reg_rsp.b_valid, in_reset);
      check_known("reg_rsp_o.ar_ready", reg_rsp.ar_ready, 1'b0);
      check_known("reg_rsp_o.r_valid", reg_rsp.r_valid, in_reset);
      check_known("mem_req_o.aw_valid", mem_req.aw_valid, in_reset);
      check_known("mem_req_o.w_valid", mem_req.w_valid, in_reset);
      check_known("mem_req_o.b_ready", mem_req.b_ready, 1'b0);
      check_known("mem_req_o.ar_valid", mem_req.ar_valid, in_reset);
      check_known("mem_req_o.r_ready", mem_req.r_ready, 1'b0);
      check_known("irq_o", irq, 1'b0);
    end
  end
`endif

  // Drive idle ports with unknown payloads
  // Valid inputs are low and ready inputs high, as an SoC holds them
  // around reset. Every other input bit stays unknown throughout.
  initial begin
    reg_req = 'x;
    reg_req.aw_valid = 1'b0;
    reg_req.w_valid = 1'b0;
    reg_req.ar_valid = 1'b0;
    reg_req.b_ready = 1'b1;
    reg_req.r_ready = 1'b1;
    mem_rsp = 'x;
    mem_rsp.aw_ready = 1'b1;
    mem_rsp.ar_ready = 1'b1;
    mem_rsp.w_ready = 1'b1;
    mem_rsp.b_valid = 1'b0;
    mem_rsp.r_valid = 1'b0;
  end

  // Start from unknown, reset, then run idle
  initial begin
    rst_n = 1'bx;
    cycle = 0;
    failures = 0;
    checks = 0;
    in_reset = 1'b0;
    checking = 1'b0;
    run_cycle = 0;
    $display("reset from X: %0d cycles unknown, %0d in reset, %0d after", UnknownCycles,
             ResetCycles, RunCycles);
    repeat (UnknownCycles) @(posedge clk);

    rst_n = 1'b0;
    in_reset = 1'b1;
    @(posedge clk);
    checking = 1'b1;
    for (int unsigned i = 1; i < ResetCycles; i++) begin
      @(posedge clk);
      cycle++;
    end
    $display("reset from X: releasing reset after %0d checks", checks);

    rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (RunCycles) begin
      @(posedge clk);
      cycle++;
      run_cycle++;
    end
    @(negedge clk);
    checking = 1'b0;

    $display("reset from X: %0d checks of 11 control outputs, %0d failures", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $fatal(1, "reset from X: control outputs unknown or active after reset");
    end
    $finish;
  end

endmodule
