// Flop FIFO

module ion_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  data_t                       in_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output data_t                       out_data,
    output logic  [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam pointer_t LastEntry = pointer_t'(Depth - 1);
  localparam count_t FullCount = count_t'(Depth);

  data_t    storage       [Depth];
  pointer_t write_pointer;
  pointer_t read_pointer;
  count_t   fill;
  logic     push;
  logic     pop;

  // Handshakes
  assign in_ready  = (fill != FullCount);
  assign out_valid = (fill != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign count     = fill;

  // Select the head entry
  // The select is written as a decode so that a depth other than a power of
  // two has no index past the last entry.
  always_comb begin
    out_data = storage[0];
    for (int unsigned index = 1; index < Depth; index++) begin
      if (read_pointer == pointer_t'(index)) begin
        out_data = storage[index];
      end
    end
  end

  // Pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      fill          <= '0;
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LastEntry) ? '0 : write_pointer + pointer_t'(1);
      end
      if (pop) begin
        read_pointer <= (read_pointer == LastEntry) ? '0 : read_pointer + pointer_t'(1);
      end
      if (push && !pop) begin
        fill <= fill + count_t'(1);
      end else if (pop && !push) begin
        fill <= fill - count_t'(1);
      end
    end
  end

  // Entry storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= in_data;
    end
  end

  // Assertions
  if (Depth < 2) begin : gen_depth_check
    $error("ion_fifo: Depth must be at least 2");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_fifo_no_push_when_full :
  assert property (push |-> fill < FullCount)
  else $error("ion_fifo: push while full");

  ion_fifo_no_pop_when_empty :
  assert property (pop |-> fill != '0)
  else $error("ion_fifo: pop while empty");

  ion_fifo_fill_flags :
  assert property (in_ready == (fill != FullCount) && out_valid == (fill != '0))
  else $error("ion_fifo: handshake flags disagree with fill level %0d", fill);

  // The fill counter can hold a value past the depth unless the depth is one less than a power of two
  if ((2 ** CountWidth) - 1 > Depth) begin : gen_fill_range
    ion_fifo_fill_range :
    assert property (fill <= FullCount)
    else $error("ion_fifo: fill level %0d past the depth", fill);
  end

  ion_fifo_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("ion_fifo: out_data changed while stalled");
`endif

endmodule
