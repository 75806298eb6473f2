// Arithmetic leaf testbench

module tb_fp32_add;

  localparam int AddLatency = 3;
  localparam int MulLatency = 2;
  localparam int ResetRunLength = 16;
  localparam int ProgressStep = 50_000;
  localparam int ReportLimit = 20;
  localparam int ErrorLimit = 20;
  localparam int BubbleOdds = 32;

  typedef logic [31:0] index_t;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    logic [7:0]  kind;
  } vector_t;

  typedef vector_t vector_queue_t[$];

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

  // Adder under test
  logic          add_in_valid;
  logic   [31:0] add_a;
  logic   [31:0] add_b;
  index_t        add_in_side;
  logic          add_out_valid;
  logic   [31:0] add_sum;
  index_t        add_out_side;

  ion_fp32_add #(
      .side_t(index_t)
  ) u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .a        (add_a),
      .b        (add_b),
      .in_side  (add_in_side),
      .out_valid(add_out_valid),
      .sum      (add_sum),
      .out_side (add_out_side)
  );

  // Multiplier under test
  logic          mul_in_valid;
  logic   [15:0] mul_a;
  logic   [15:0] mul_b;
  index_t        mul_in_side;
  logic          mul_out_valid;
  logic   [31:0] mul_prod;
  index_t        mul_out_side;

  ion_bf16_mul #(
      .side_t(index_t)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .a        (mul_a),
      .b        (mul_b),
      .in_side  (mul_in_side),
      .out_valid(mul_out_valid),
      .prod     (mul_prod),
      .out_side (mul_out_side)
  );

  vector_queue_t add_vectors;
  vector_queue_t mul_vectors;
  issue_t        add_issued      [$];
  issue_t        mul_issued      [$];

  int            cycle = 0;
  int            passed = 0;
  int            failed = 0;
  int            add_checked = 0;
  int            mul_checked = 0;
  int            add_next = 0;
  int            mul_next = 0;

  // Read one vector file
  function automatic vector_queue_t load(input string plusarg, input string label);
    vector_queue_t vectors;
    string         path;
    int            handle;
    int            count;
    int            items;
    vector_t       vector;

    if (!$value$plusargs({plusarg, "=%s"}, path)) begin
      $fatal(1, "%s: no +%s=<file> given", label, plusarg);
    end
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "%s: cannot open %s", label, path);
    end
    items = $fscanf(handle, "%d\n", count);
    if (items != 1 || count <= 0) begin
      $fatal(1, "%s: %s has no vector count", label, path);
    end
    for (int line = 0; line < count; line++) begin
      items = $fscanf(handle, "%h %h %h %h\n", vector.a, vector.b, vector.expected, vector.kind);
      if (items != 4) begin
        $fatal(1, "%s: %s ends after %0d of %0d vectors", label, path, line, count);
      end
      vectors.push_back(vector);
    end
    $fclose(handle);
    $display("%s: read %0d vectors from %s", label, vectors.size(), path);
    return vectors;
  endfunction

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

  // Check the adder output of this cycle
  function automatic void check_add();
    issue_t  issue;
    vector_t vector;

    if ($isunknown(add_out_valid)) begin
      fail($sformatf("fp32_add: out_valid unknown in cycle %0d", cycle));
      return;
    end
    if (add_issued.size() != 0 && add_issued[0].cycle + AddLatency < cycle) begin
      issue = add_issued.pop_front();
      fail($sformatf("fp32_add: vector %0d gave no result", issue.index));
    end
    if (!add_out_valid) begin
      return;
    end
    if (add_issued.size() == 0) begin
      fail($sformatf("fp32_add: result with nothing issued in cycle %0d", cycle));
      return;
    end
    issue  = add_issued.pop_front();
    vector = add_vectors[issue.index];
    add_checked++;
    if (issue.cycle + AddLatency != cycle) begin
      fail($sformatf("fp32_add: vector %0d came after %0d cycles", issue.index, cycle - issue.cycle
           ));
    end else if (add_out_side !== issue.index) begin
      fail($sformatf("fp32_add: vector %0d carried side %h", issue.index, add_out_side));
    end else if (add_sum !== vector.expected) begin
      fail($sformatf(
           "fp32_add: vector %0d class %0d: %h + %h gave %h, expected %h",
           issue.index,
           vector.kind,
           vector.a,
           vector.b,
           add_sum,
           vector.expected
           ));
    end else begin
      passed++;
    end
    if (add_checked % ProgressStep == 0) begin
      $display("fp32_add: %0d results checked, %0d failed so far", add_checked, failed);
    end
  endfunction

  // Check the multiplier output of this cycle
  function automatic void check_mul();
    issue_t  issue;
    vector_t vector;

    if ($isunknown(mul_out_valid)) begin
      fail($sformatf("bf16_mul: out_valid unknown in cycle %0d", cycle));
      return;
    end
    if (mul_issued.size() != 0 && mul_issued[0].cycle + MulLatency < cycle) begin
      issue = mul_issued.pop_front();
      fail($sformatf("bf16_mul: vector %0d gave no result", issue.index));
    end
    if (!mul_out_valid) begin
      return;
    end
    if (mul_issued.size() == 0) begin
      fail($sformatf("bf16_mul: result with nothing issued in cycle %0d", cycle));
      return;
    end
    issue  = mul_issued.pop_front();
    vector = mul_vectors[issue.index];
    mul_checked++;
    if (issue.cycle + MulLatency != cycle) begin
      fail($sformatf("bf16_mul: vector %0d came after %0d cycles", issue.index, cycle - issue.cycle
           ));
    end else if (mul_out_side !== issue.index) begin
      fail($sformatf("bf16_mul: vector %0d carried side %h", issue.index, mul_out_side));
    end else if (mul_prod !== vector.expected) begin
      fail($sformatf(
           "bf16_mul: vector %0d class %0d: %h * %h gave %h, expected %h",
           issue.index,
           vector.kind,
           vector.a[15:0],
           vector.b[15:0],
           mul_prod,
           vector.expected
           ));
    end else begin
      passed++;
    end
    if (mul_checked % ProgressStep == 0) begin
      $display("bf16_mul: %0d results checked, %0d failed so far", mul_checked, failed);
    end
  endfunction

  // Present the next vector of each unit, with rare bubbles
  function automatic void drive(input bit bubbles, input int add_last, input int mul_last);
    add_in_valid = 1'b0;
    mul_in_valid = 1'b0;
    add_a = 'x;
    add_b = 'x;
    add_in_side = 'x;
    mul_a = 'x;
    mul_b = 'x;
    mul_in_side = 'x;

    if (add_next < add_last && !(bubbles && $urandom_range(BubbleOdds - 1) == 0)) begin
      add_in_valid = 1'b1;
      add_a = add_vectors[add_next].a;
      add_b = add_vectors[add_next].b;
      add_in_side = index_t'(add_next);
      add_issued.push_back('{index: index_t'(add_next), cycle: cycle});
      add_next++;
    end
    if (mul_next < mul_last && !(bubbles && $urandom_range(BubbleOdds - 1) == 0)) begin
      mul_in_valid = 1'b1;
      mul_a = mul_vectors[mul_next].a[15:0];
      mul_b = mul_vectors[mul_next].b[15:0];
      mul_in_side = index_t'(mul_next);
      mul_issued.push_back('{index: index_t'(mul_next), cycle: cycle});
      mul_next++;
    end
  endfunction

  // Advance one cycle, checking then driving
  task automatic step(input bit bubbles, input int add_last, input int mul_last);
    @(negedge clk);
    cycle++;
    check_add();
    check_mul();
    drive(bubbles, add_last, mul_last);
  endtask

  initial begin
    int add_total;
    int mul_total;
    int limit;

    rst_n = 1'b0;
    add_in_valid = 1'b0;
    mul_in_valid = 1'b0;

    // Load vectors
    add_vectors = load("add_vectors", "fp32_add");
    mul_vectors = load("mul_vectors", "bf16_mul");

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run every vector through both units
    limit = 2 * (add_vectors.size() + mul_vectors.size()) + 100;
    while (add_next < add_vectors.size() || mul_next < mul_vectors.size() ||
           add_issued.size() != 0 || mul_issued.size() != 0) begin
      step(1'b1, add_vectors.size(), mul_vectors.size());
      if (cycle > limit) begin
        $fatal(1, "timed out after %0d cycles", cycle);
      end
    end
    add_total = add_checked;
    mul_total = mul_checked;
    $display("main run: fp32_add %0d of %0d, bf16_mul %0d of %0d vectors checked", add_total,
             add_vectors.size(), mul_total, mul_vectors.size());
    if (add_total != add_vectors.size() || mul_total != mul_vectors.size()) begin
      fail("main run did not check every vector");
    end

    // Reset in mid-traffic
    $display("reset run: reset with both pipelines full");
    add_next = 0;
    mul_next = 0;
    repeat (ResetRunLength) step(1'b0, ResetRunLength, ResetRunLength);
    #2 rst_n = 1'b0;
    #1
    if (add_out_valid !== 1'b0 || mul_out_valid !== 1'b0) begin
      fail("out_valid did not drop at reset");
    end
    add_issued.delete();
    mul_issued.delete();
    add_total = add_checked;
    mul_total = mul_checked;
    add_in_valid = 1'b0;
    mul_in_valid = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (add_out_valid !== 1'b0 || mul_out_valid !== 1'b0) begin
        fail("out_valid asserted in reset");
      end
    end

    // Present a vector in the first cycle after reset
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    add_next = 0;
    mul_next = 0;
    drive(1'b0, 2 * ResetRunLength, 2 * ResetRunLength);
    while (add_next < 2 * ResetRunLength || add_issued.size() != 0 || mul_issued.size() != 0) begin
      step(1'b0, 2 * ResetRunLength, 2 * ResetRunLength);
    end
    $display("reset run: fp32_add %0d, bf16_mul %0d vectors checked after reset",
             add_checked - add_total, mul_checked - mul_total);
    if (add_checked - add_total != 2 * ResetRunLength || mul_checked - mul_total != 2 * ResetRunLength) begin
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
