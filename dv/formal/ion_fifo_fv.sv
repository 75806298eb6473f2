// FIFO proof

module ion_fifo_fv #(
    parameter int unsigned Depth = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [7:0] in_data,
    input logic       out_ready,
    input logic       choose
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [7:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   in_ready;
  logic   out_valid;
  data_t  out_data;
  count_t count;
  logic   push;
  logic   pop;

  ion_fifo #(
      .data_t(data_t),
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

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start from reset
  logic first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
    assume (rst_n != first_q);
  end

  // Follow one entry, chosen by the solver, from push to pop
  logic   tracked_q;
  data_t  tracked_data_q;
  count_t ahead_q;
  logic   start;
  logic   leave;

  assign start = push && choose && !tracked_q;
  assign leave = tracked_q && pop && (ahead_q == '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q      <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
    end else if (start) begin
      tracked_q      <= 1'b1;
      tracked_data_q <= in_data;
      ahead_q        <= count - count_t'(pop);
    end else if (leave) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && pop) begin
      ahead_q <= ahead_q - count_t'(1);
    end
  end

  // Check order, contents and the fill level
  always @(posedge clk) begin
    if (rst_n) begin
      assert (count <= count_t'(Depth));
      assert (out_valid == (count != '0));
      assert (in_ready == (count != count_t'(Depth)));
      if (tracked_q) begin
        assert (ahead_q < count);
      end
      if (leave) begin
        assert (out_data == tracked_data_q);
      end
    end
  end

endmodule
