// One-port RAM wrapper

module ion_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wr_data,
    output logic [        Width-1:0] rd_data
);

  localparam int unsigned AddressWidth = $clog2(Depth);

  // Macros are used only where the synthesis script defines ION_ASAP7_MACROS
`ifdef ION_ASAP7_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = (Depth * Width > FlopLimitBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : gen_macros
    // Tile the array with 256 x 32 macros
    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileWidth = 32;
    localparam int unsigned TileAddressWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowSelectWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [TileAddressWidth-1:0] entry;
    logic [  RowSelectWidth-1:0] row_select;
    logic [  RowSelectWidth-1:0] read_row_q;
    logic [     PaddedWidth-1:0] padded_write_data;
    logic [     PaddedWidth-1:0] row_read_data      [Rows];
    logic [     PaddedWidth-1:0] selected_read_data;

    // Split the address into tile row and entry
    if (Rows > 1) begin : gen_row_select
      assign entry      = addr[TileAddressWidth-1:0];
      assign row_select = addr[AddressWidth-1:TileAddressWidth];
    end else begin : gen_single_row
      assign entry      = TileAddressWidth'(addr);
      assign row_select = '0;
    end

    // The macros have no write mask, so padding bits are written as zeros
    assign padded_write_data = PaddedWidth'(wr_data);

    // Tile array
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_enable;
      logic row_write;

      assign row_write  = wr_en && (row_select == RowSelectWidth'(row));
      assign row_enable = (wr_en || rd_en) && (row_select == RowSelectWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        fakeram7_256x32 u_tile (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (row_write),
            .addr_in(entry),
            .wd_in  (padded_write_data[column*TileWidth+:TileWidth]),
            .rd_out (row_read_data[row][column*TileWidth+:TileWidth])
        );
      end
    end

    // Track the row last read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (rd_en) begin
        read_row_q <= row_select;
      end
    end

    // Select the row output
    always_comb begin
      selected_read_data = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        if (read_row_q == RowSelectWidth'(row)) begin
          selected_read_data = row_read_data[row];
        end
      end
    end

    assign rd_data = selected_read_data[Width-1:0];

  end else begin : gen_flops
    logic [Width-1:0] storage[Depth];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) begin
        storage[addr] <= wr_data;
      end
    end

    // Read port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_data <= '0;
      end else if (rd_en) begin
        rd_data <= storage[addr];
      end
    end
  end

  // Assertions
  if (Depth < 2) begin : gen_depth_check
    $error("ion_ram_1p: Depth must be at least 2");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_ram_one_access :
  assert property (!(wr_en && rd_en))
  else $error("ion_ram_1p: read and write in one cycle");

  ion_ram_address_in_range :
  assert property ((wr_en || rd_en) |-> !$isunknown(addr) && int'(addr) < Depth)
  else $error("ion_ram_1p: address out of range");

  ion_ram_enables_known :
  assert property (!$isunknown({wr_en, rd_en}))
  else $error("ion_ram_1p: unknown enable");
`endif

endmodule
