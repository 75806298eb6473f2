// FIFO unit test

module tb_fifo_check #(
    parameter int unsigned Depth = 4
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned cycles,
    output logic        done
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [18:0] payload;
  } entry_t;

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 300;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned Rates[4] = '{10, 50, 90, 100};

  logic                         in_valid;
  logic                         in_ready;
  entry_t                       in_data;
  logic                         out_valid;
  logic                         out_ready;
  entry_t                       out_data;
  logic        [CountWidth-1:0] count;

  entry_t                       model          [$];
  int unsigned                  push_rate;
  int unsigned                  pop_rate;
  int unsigned                  pops_checked;
  int unsigned                  full_cycles;
  int unsigned                  errors;
  entry_t                       expected_head;
  int unsigned                  expected_count;

  ion_fifo #(
      .data_t(entry_t),
      .Depth (Depth)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Entries leave once each, in push order
  ion_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_ready |-> expected_count != 0 && out_data == expected_head)
  else $error("[tb_fifo depth %0d] popped 0x%h, expected 0x%h", Depth, out_data, expected_head);

  task automatic report(input string what, input int unsigned cycle);
    errors++;
    if (errors <= 10) begin
      $error("[tb_fifo depth %0d] cycle %0d: %s", Depth, cycle, what);
    end
    if (errors > ErrorLimit) begin
      $fatal(1, "[tb_fifo depth %0d] stopping after %0d errors", Depth, errors);
    end
  endtask

  initial begin
    done           = 1'b0;
    in_valid       = 1'b0;
    in_data        = '0;
    out_ready      = 1'b0;
    push_rate      = 50;
    pop_rate       = 50;
    pops_checked   = 0;
    full_cycles    = 0;
    errors         = 0;
    expected_head  = '0;
    expected_count = 0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Empty the model during reset
      if (!rst_n) begin
        model.delete();
        expected_count = 0;
        if (count != '0 || out_valid || !in_ready) begin
          report("not empty in reset", cycle);
        end
        in_valid  = 1'b0;
        out_ready = 1'b0;
        continue;
      end

      // Compare status and head
      if (count !== CountWidth'(model.size())) begin
        report($sformatf("count %0d, model holds %0d", count, model.size()), cycle);
      end
      if (in_ready !== (model.size() < Depth)) begin
        report($sformatf("in_ready %b with %0d entries", in_ready, model.size()), cycle);
      end
      if (out_valid !== (model.size() != 0)) begin
        report($sformatf("out_valid %b with %0d entries", out_valid, model.size()), cycle);
      end
      if (out_valid && model.size() != 0 && out_data !== model[0]) begin
        report($sformatf("out_data 0x%h, expected 0x%h", out_data, model[0]), cycle);
      end
      if (model.size() == Depth) begin
        full_cycles++;
      end

      // Change rates every phase
      if (cycle % PhaseCycles == 0) begin
        push_rate = Rates[$urandom_range(3)];
        pop_rate  = Rates[$urandom_range(3)];
      end

      // Drive both sides
      in_valid = ($urandom_range(99) < push_rate);
      in_data = entry_t'($urandom);
      out_ready = ($urandom_range(99) < pop_rate);

      // Show the head that the next edge may pop
      expected_count = model.size();
      expected_head = (model.size() != 0) ? model[0] : '0;

      // Update the model
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops_checked++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end

    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b0;

    if (pops_checked < cycles / 8 || full_cycles == 0) begin
      $error("[tb_fifo depth %0d] too little checked: %0d pops, %0d full cycles", Depth,
             pops_checked, full_cycles);
    end
    $display("[tb_fifo depth %0d] %0d pops checked, %0d full cycles, %0d errors", Depth,
             pops_checked, full_cycles, errors);
    done = 1'b1;
  end

endmodule

module tb_fifo;

  localparam int unsigned Instances = 5;
  localparam int unsigned TimeoutCycles = 1_000_000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic        [Instances-1:0] done;
  int unsigned                 cycles;

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 6000;
    end
    $display("[tb_fifo] %0d cycles per instance", cycles);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset once in mid-traffic
    repeat (cycles / 2) @(posedge clk);
    $display("[tb_fifo] reset in mid-traffic");
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    wait (&done);
    $display("[tb_fifo] finished");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "[tb_fifo] timeout");
  end

  for (genvar index = 0; index < Instances; index++) begin : gen_check
    localparam int unsigned Depths[Instances] = '{2, 3, 4, 5, 8};

    tb_fifo_check #(
        .Depth(Depths[index])
    ) u_check (
        .clk   (clk),
        .rst_n (rst_n),
        .cycles(cycles),
        .done  (done[index])
    );
  end

endmodule
