// Two-port RAM wrapper

module ion_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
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
    // Pick the tile shape by depth
    // Arrays of up to 32 entries take the 32-entry tile, so that a shallow,
    // wide array does not leave most rows of the 128-entry tile unused.
    localparam int unsigned ShallowTileDepth = 32;
    localparam bit ShallowTiles = (Depth <= ShallowTileDepth);
    localparam int unsigned TileDepth = ShallowTiles ? ShallowTileDepth : 128;
    localparam int unsigned TileWidth = ShallowTiles ? 46 : 64;
    localparam int unsigned TileAddressWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;
    localparam int unsigned RowSelectWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam logic [PaddedWidth-1:0] WriteMask = PaddedWidth'({Width{1'b1}});

    logic [TileAddressWidth-1:0] write_entry;
    logic [TileAddressWidth-1:0] read_entry;
    logic [  RowSelectWidth-1:0] write_row;
    logic [  RowSelectWidth-1:0] read_row;
    logic [  RowSelectWidth-1:0] read_row_q;
    logic [     PaddedWidth-1:0] padded_write_data;
    logic [     PaddedWidth-1:0] row_read_data      [Rows];
    logic [     PaddedWidth-1:0] selected_read_data;

    // Split addresses into tile row and entry
    if (Rows > 1) begin : gen_row_select
      assign write_entry = wr_addr[TileAddressWidth-1:0];
      assign read_entry  = rd_addr[TileAddressWidth-1:0];
      assign write_row   = wr_addr[AddressWidth-1:TileAddressWidth];
      assign read_row    = rd_addr[AddressWidth-1:TileAddressWidth];
    end else begin : gen_single_row
      assign write_entry = TileAddressWidth'(wr_addr);
      assign read_entry  = TileAddressWidth'(rd_addr);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    assign padded_write_data = PaddedWidth'(wr_data);

    // Tile array
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_write;
      logic row_read;

      assign row_write = wr_en && (write_row == RowSelectWidth'(row));
      assign row_read  = rd_en && (read_row == RowSelectWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (ShallowTiles) begin : gen_regfile_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_entry),
              .rdata_out(row_read_data[row][column*TileWidth+:TileWidth]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_entry),
              .wdata_in (padded_write_data[column*TileWidth+:TileWidth]),
              .wmask_in (WriteMask[column*TileWidth+:TileWidth])
          );
        end else begin : gen_regfile_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_entry),
              .rdata_out(row_read_data[row][column*TileWidth+:TileWidth]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_entry),
              .wdata_in (padded_write_data[column*TileWidth+:TileWidth]),
              .wmask_in (WriteMask[column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Track the row last read
    // Only the addressed row is enabled, so every other tile keeps its output
    // and the held row select keeps rd_data stable between reads.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (rd_en) begin
        read_row_q <= read_row;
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
        storage[wr_addr] <= wr_data;
      end
    end

    // Read port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_data <= '0;
      end else if (rd_en) begin
        rd_data <= storage[rd_addr];
      end
    end
  end

  // Assertions
  if (Depth < 2) begin : gen_depth_check
    $error("ion_ram_1r1w: Depth must be at least 2");
  end

`ifndef SYNTHESIS
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  ion_ram_write_in_range :
  assert property (wr_en |-> !$isunknown(wr_addr) && int'(wr_addr) < Depth)
  else $error("ion_ram_1r1w: write address out of range");

  ion_ram_read_in_range :
  assert property (rd_en |-> !$isunknown(rd_addr) && int'(rd_addr) < Depth)
  else $error("ion_ram_1r1w: read address out of range");

  ion_ram_enables_known :
  assert property (!$isunknown({wr_en, rd_en}))
  else $error("ion_ram_1r1w: unknown enable");
`endif

endmodule
