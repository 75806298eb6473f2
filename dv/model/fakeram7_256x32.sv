// One-port RAM macro model

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] storage[256];

  // Access one word per enabled cycle
  // A write leaves the read data unknown, so that a design which samples it
  // after a write, rather than one cycle after a read, fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

  // Assertions
  ion_fakeram_address_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram7_256x32: unknown address or write enable");

endmodule
