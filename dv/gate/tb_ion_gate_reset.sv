// Reset from unknown state

module tb_ion_gate_reset;

  import ion_pkg::*;

  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 256;

  logic          clk;
  logic          rst_n;
  ion_lite_req_t reg_req;
  ion_lite_rsp_t reg_rsp;
  ion_axi_req_t  mem_req;
  ion_axi_rsp_t  mem_rsp;
  logic          irq;

  int unsigned   cycle;
  int unsigned   failures;
  int unsigned   checks;
  bit            in_reset;
  bit            checking;

  // Top of build S or build Q
`ifdef ION_BUILD_Q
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
      $error("cycle %0d: %s is high in reset", cycle, name);
    end
  endtask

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
