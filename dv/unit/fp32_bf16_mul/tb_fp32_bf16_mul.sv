// Binary32 by bfloat16 multiplier testbench

module tb_fp32_bf16_mul;

  import ion_pkg::WideMulLatency;

  localparam int ResetRunLength = 16;
  localparam int ProgressStep = 25_000;
  localparam int ReportLimit = 20;
  localparam int ErrorLimit = 20;
  localparam int BubbleOdds = 16;

  typedef logic [31:0] index_t;

  typedef struct {
    logic [31:0] a;
    logic [15:0] b;
    logic [31:0] prod;
    logic [31:0] rem;
    logic [7:0]  kind;
  } vector_t;

  typedef struct {
    index_t index;
    int     cycle;
  } issue_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Multipliers under test, with and without the remainder
  logic          in_valid;
  logic   [31:0] in_a;
  logic   [15:0] in_b;
  index_t        in_side;
  logic          out_valid;
  logic   [31:0] out_prod;
  logic   [31:0] out_rem;
  index_t        out_side;
  logic          plain_valid;
  logic   [31:0] plain_prod;
  logic   [31:0] plain_rem;
  index_t        plain_side;

  ion_fp32_bf16_mul #(
      .side_t(index_t)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (in_a),
      .b        (in_b),
      .in_side  (in_side),
      .out_valid(out_valid),
      .prod     (out_prod),
      .rem      (out_rem),
      .out_side (out_side)
  );

  ion_fp32_bf16_mul #(
      .side_t   (index_t),
      .Remainder(1'b0)
  ) u_plain (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (in_a),
      .b        (in_b),
      .in_side  (in_side),
      .out_valid(plain_valid),
      .prod     (plain_prod),
      .rem      (plain_rem),
      .out_side (plain_side)
  );

  vector_t vectors      [  $];
  issue_t  issued       [  $];

  int      cycle = 0;
  int      passed = 0;
  int      failed = 0;
  int      checked = 0;
  int      next = 0;
  int      class_checked[256];

  // Read the vector file
  task automatic load();
    string   path;
    int      handle;
    int      count;
    int      items;
    vector_t vector;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "fp32_bf16_mul: no +vectors=<file> given");
    end
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "fp32_bf16_mul: cannot open %s", path);
    end
    items = $fscanf(handle, "%d\n", count);
    if (items != 1 || count <= 0) begin
      $fatal(1, "fp32_bf16_mul: %s has no vector count", path);
    end
    for (int line = 0; line < count; line++) begin
      items = $fscanf(handle, "%h %h %h %h %h\n", vector.a, vector.b, vector.prod, vector.rem,
                      vector.kind);
      if (items != 5) begin
        $fatal(1, "fp32_bf16_mul: %s ends after %0d of %0d vectors", path, line, count);
      end
      vectors.push_back(vector);
    end
    $fclose(handle);
    $display("fp32_bf16_mul: read %0d vectors from %s", vectors.size(), path);
  endtask

  // Record a mismatch
  function automatic void fail(input string message);
    failed++;
    if (failed <= ReportLimit) begin
      $error("%s", message);
    end
    if (failed > ErrorLimit) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stopping after %0d mismatches", failed);
    end
  endfunction

  // Check the outputs of this cycle
  function automatic void check();
    issue_t  issue;
    vector_t vector;

    if ($isunknown(out_valid) || $isunknown(plain_valid)) begin
      fail($sformatf("out_valid unknown in cycle %0d", cycle));
      return;
    end
    if (out_valid != plain_valid) begin
      fail($sformatf("the two multipliers disagree on out_valid in cycle %0d", cycle));
    end
    if (issued.size() != 0 && issued[0].cycle + WideMulLatency < cycle) begin
      issue = issued.pop_front();
      fail($sformatf("vector %0d gave no result", issue.index));
    end
    if (!out_valid) begin
      return;
    end
    if (issued.size() == 0) begin
      fail($sformatf("result with nothing issued in cycle %0d", cycle));
      return;
    end
    issue  = issued.pop_front();
    vector = vectors[issue.index];
    checked++;
    class_checked[vector.kind]++;
    if (issue.cycle + WideMulLatency != cycle) begin
      fail($sformatf("vector %0d came after %0d cycles", issue.index, cycle - issue.cycle));
    end else if (out_side !== issue.index || plain_side !== issue.index) begin
      fail($sformatf("vector %0d carried side %h and %h", issue.index, out_side, plain_side));
    end else if (out_prod !== vector.prod || out_rem !== vector.rem) begin
      fail($sformatf(
           "vector %0d class %0d: %h * %h gave %h rem %h, expected %h rem %h",
           issue.index,
           vector.kind,
           vector.a,
           vector.b,
           out_prod,
           out_rem,
           vector.prod,
           vector.rem
           ));
    end else if (plain_prod !== vector.prod || plain_rem !== 32'h0) begin
      fail($sformatf(
           "vector %0d class %0d: without remainder %h * %h gave %h rem %h, expected %h rem 0",
           issue.index,
           vector.kind,
           vector.a,
           vector.b,
           plain_prod,
           plain_rem,
           vector.prod
           ));
    end else begin
      passed++;
    end
    if (checked % ProgressStep == 0) begin
      $display("fp32_bf16_mul: %0d results checked, %0d failed so far", checked, failed);
    end
  endfunction

  // Present the next vector, with random bubbles
  function automatic void drive(input bit bubbles, input int last);
    in_valid = 1'b0;
    in_a     = 'x;
    in_b     = 'x;
    in_side  = 'x;
    if (next < last && !(bubbles && $urandom_range(BubbleOdds - 1) == 0)) begin
      in_valid = 1'b1;
      in_a     = vectors[next].a;
      in_b     = vectors[next].b;
      in_side  = index_t'(next);
      issued.push_back('{index: index_t'(next), cycle: cycle});
      next++;
    end
  endfunction

  // Advance one cycle, checking then driving
  task automatic step(input bit bubbles, input int last);
    @(negedge clk);
    cycle++;
    check();
    drive(bubbles, last);
  endtask

  initial begin
    int total;
    int limit;

    rst_n    = 1'b0;
    in_valid = 1'b0;
    load();

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run every vector
    limit = 2 * vectors.size() + 100;
    while (next < vectors.size() || issued.size() != 0) begin
      step(1'b1, vectors.size());
      if (cycle > limit) begin
        $fatal(1, "watchdog: timed out after %0d cycles", cycle);
      end
    end
    $display("main run: %0d of %0d vectors checked", checked, vectors.size());
    for (int kind = 0; kind < 256; kind++) begin
      if (class_checked[kind] != 0) begin
        $display("main run: class %0d: %0d vectors", kind, class_checked[kind]);
      end
    end
    if (checked != vectors.size()) begin
      fail("main run did not check every vector");
    end

    // Reset with the pipeline full
    $display("reset run: reset with the pipeline full");
    next = 0;
    repeat (ResetRunLength) step(1'b0, ResetRunLength);
    #2 rst_n = 1'b0;
    #1
    if (out_valid !== 1'b0 || plain_valid !== 1'b0) begin
      fail("out_valid did not drop at reset");
    end
    issued.delete();
    total    = checked;
    in_valid = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (out_valid !== 1'b0 || plain_valid !== 1'b0) begin
        fail("out_valid asserted in reset");
      end
    end

    // Present a vector in the first cycle after reset
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    next  = 0;
    drive(1'b0, 2 * ResetRunLength);
    while (next < 2 * ResetRunLength || issued.size() != 0) begin
      step(1'b0, 2 * ResetRunLength);
    end
    $display("reset run: %0d vectors checked after reset", checked - total);
    if (checked - total != 2 * ResetRunLength) begin
      fail("reset run did not check every vector");
    end

    // Report
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%0d mismatches", failed);
    end
    $finish;
  end

endmodule
