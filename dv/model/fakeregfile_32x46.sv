// Small register file macro model

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  localparam int unsigned Entries = 32;
  localparam int unsigned Bits = 46;

  logic [Bits-1:0] entries[Entries];

  // Merge masked bits into the addressed entry
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int unsigned bit_index = 0; bit_index < Bits; bit_index++) begin
        if (wmask_in[bit_index]) begin
          entries[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  // Register the read word and hold it between reads
  // A read and a write of one entry on the same edge return the old word,
  // which the RAM wrapper expects.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= entries[raddr_in];
    end
  end

  // Assertions
  ion_fakeregfile_write_address_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("fakeregfile_32x46: unknown write address");

  ion_fakeregfile_read_address_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_32x46: unknown read address");

endmodule
