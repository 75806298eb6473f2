// Register file macro model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] storage[128];

  // Write the bits whose mask is set
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one cycle after ren_in and hold until the next read
  // With one clock on both ports, a read of the entry being written returns the
  // old word. The wrapper relies on that order.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

  // Assertions
  ion_fakeregfile_write_address_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("fakeregfile_128x64: unknown write address");

  ion_fakeregfile_read_address_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_128x64: unknown read address");

endmodule
