// RAM wrapper unit test

module tb_ram_check #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    parameter int unsigned TileDepth = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned cycles,
    output logic        done
);

  localparam int unsigned AddressWidth = $clog2(Depth);
  localparam int unsigned ErrorLimit = 20;

  typedef logic [AddressWidth-1:0] address_t;
  typedef logic [Width-1:0] word_t;

  logic        wr_en;
  address_t    wr_addr;
  word_t       wr_data;
  logic        rd_en;
  address_t    rd_addr;
  word_t       rd_data;

  word_t       reference      [Depth];
  bit          written        [Depth];
  word_t       expected;
  bit          expected_known;
  int unsigned reads_checked;
  int unsigned collisions;
  int unsigned errors;

  ion_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Check the tile shape that the wrapper picked
`ifdef ION_ASAP7_MACROS
  if (TileDepth != 0) begin : gen_tile_check
    initial begin
      if (u_dut.gen_macros.TileDepth != TileDepth) begin
        $error("[tb_ram %0dx%0d] tiles of %0d entries, expected %0d", Depth, Width,
               u_dut.gen_macros.TileDepth, TileDepth);
      end else begin
        $display("[tb_ram %0dx%0d] tiles of %0d entries and %0d bits", Depth, Width,
                 u_dut.gen_macros.TileDepth, u_dut.gen_macros.TileWidth);
      end
    end
  end
`endif

  function automatic word_t random_word();
    word_t word = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = word_t'({word, 32'($urandom)});
    end
    return word;
  endfunction

  function automatic address_t random_address();
    return address_t'($urandom_range(Depth - 1));
  endfunction

  initial begin
    done           = 1'b0;
    wr_en          = 1'b0;
    rd_en          = 1'b0;
    wr_addr        = '0;
    rd_addr        = '0;
    wr_data        = '0;
    expected_known = 1'b0;
    reads_checked  = 0;
    collisions     = 0;
    errors         = 0;
    foreach (written[index]) written[index] = 1'b0;

    wait (rst_n);

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Check the held read word
      if (expected_known) begin
        reads_checked++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 10) begin
            $error("[tb_ram %0dx%0d] cycle %0d: read 0x%h, expected 0x%h", Depth, Width, cycle,
                   rd_data, expected);
          end
          if (errors > ErrorLimit) begin
            $fatal(1, "[tb_ram %0dx%0d] stopping after %0d errors", Depth, Width, errors);
          end
        end
      end

      // Drive the next request
      wr_en   = ($urandom_range(99) < 60);
      wr_addr = random_address();
      wr_data = random_word();
      rd_en   = ($urandom_range(99) < 50);
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : random_address();

      // Update the reference, reading before writing
      if (rd_en) begin
        expected       = reference[rd_addr];
        expected_known = written[rd_addr];
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
        end
      end
      if (wr_en) begin
        reference[wr_addr] = wr_data;
        written[wr_addr]   = 1'b1;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;

    if (reads_checked < cycles / 4 || collisions == 0) begin
      $error("[tb_ram %0dx%0d] too little checked: %0d reads, %0d collisions", Depth, Width,
             reads_checked, collisions);
    end
    $display("[tb_ram %0dx%0d] %0d reads checked, %0d same-address collisions, %0d errors", Depth,
             Width, reads_checked, collisions, errors);
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int unsigned Instances = 8;
  localparam int unsigned TimeoutCycles = 1_000_000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic        [Instances-1:0] done;
  int unsigned                 cycles;

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 4000;
    end
`ifdef ION_ASAP7_MACROS
    $display("[tb_ram] macro tiles, %0d cycles per array", cycles);
`else
    $display("[tb_ram] behavioral arrays, %0d cycles per array", cycles);
`endif
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("[tb_ram] finished");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "[tb_ram] timeout");
  end

  // Arrays under and at the flop limit
  tb_ram_check #(
      .Depth(16),
      .Width(8)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[0])
  );

  tb_ram_check #(
      .Depth(64),
      .Width(64)
  ) u_limit (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[1])
  );

  // Arrays that fill part of a tile
  tb_ram_check #(
      .Depth    (200),
      .Width    (40),
      .TileDepth(128)
  ) u_deep (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[2])
  );

  tb_ram_check #(
      .Depth    (48),
      .Width    (100),
      .TileDepth(128)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[3])
  );

  // Reorder buffer shape
  tb_ram_check #(
      .Depth    (512),
      .Width    (256),
      .TileDepth(128)
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[4])
  );

  // Arrays of up to 32 entries on the small tile
  tb_ram_check #(
      .Depth    (16),
      .Width    (512),
      .TileDepth(32)
  ) u_result (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[5])
  );

  tb_ram_check #(
      .Depth    (32),
      .Width    (140),
      .TileDepth(32)
  ) u_shallow (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[6])
  );

  // First depth on the large tile
  tb_ram_check #(
      .Depth    (33),
      .Width    (130),
      .TileDepth(128)
  ) u_boundary (
      .clk   (clk),
      .rst_n (rst_n),
      .cycles(cycles),
      .done  (done[7])
  );

endmodule
