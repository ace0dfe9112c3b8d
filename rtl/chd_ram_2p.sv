// Two-port RAM wrapper

module chd_ram_2p #(
    parameter int Depth = 32,
    parameter int Width = 46,
    localparam int AddressWidth = $clog2(Depth)
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       Width-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       Width-1:0] read_data
);

  localparam int FlopLimitBits = 4096;
  localparam int SmallDepth = 32;
  localparam int SmallWidth = 46;
  localparam int MediumDepth = 64;
  localparam int MediumWidth = 64;
  localparam int LargeDepth = 128;
  localparam int LargeWidth = 64;

  if (Depth * Width <= FlopLimitBits) begin : g_flops
    logic [Width-1:0] storage[Depth];

    // Model a one-cycle read
    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_address];
      end
    end
  end else if (Depth <= SmallDepth) begin : g_small
    localparam int Tiles = (Width + SmallWidth - 1) / SmallWidth;
    logic [  Tiles*SmallWidth-1:0] write_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last tile are never read
    logic [  Tiles*SmallWidth-1:0] read_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [$clog2(SmallDepth)-1:0] write_row;
    logic [$clog2(SmallDepth)-1:0] read_row;

    assign write_padded = (Tiles * SmallWidth)'(write_data);
    assign read_data = read_padded[Width-1:0];
    assign write_row = $clog2(SmallDepth)'(write_address);
    assign read_row = $clog2(SmallDepth)'(read_address);

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_row),
          .rdata_out(read_padded[tile*SmallWidth+:SmallWidth]),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_row),
          .wdata_in (write_padded[tile*SmallWidth+:SmallWidth])
      );
    end
  end else if (Depth <= MediumDepth) begin : g_medium
    localparam int Tiles = (Width + MediumWidth - 1) / MediumWidth;
    logic [  Tiles*MediumWidth-1:0] write_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last tile are never read
    logic [  Tiles*MediumWidth-1:0] read_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [$clog2(MediumDepth)-1:0] write_row;
    logic [$clog2(MediumDepth)-1:0] read_row;

    assign write_padded = (Tiles * MediumWidth)'(write_data);
    assign read_data = read_padded[Width-1:0];
    assign write_row = $clog2(MediumDepth)'(write_address);
    assign read_row = $clog2(MediumDepth)'(read_address);

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_row),
          .rdata_out(read_padded[tile*MediumWidth+:MediumWidth]),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_row),
          .wdata_in (write_padded[tile*MediumWidth+:MediumWidth])
      );
    end
  end else if (Depth <= LargeDepth) begin : g_large
    localparam int Tiles = (Width + LargeWidth - 1) / LargeWidth;
    logic [  Tiles*LargeWidth-1:0] write_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last tile are never read
    logic [  Tiles*LargeWidth-1:0] read_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [$clog2(LargeDepth)-1:0] write_row;
    logic [$clog2(LargeDepth)-1:0] read_row;

    assign write_padded = (Tiles * LargeWidth)'(write_data);
    assign read_data = read_padded[Width-1:0];
    assign write_row = $clog2(LargeDepth)'(write_address);
    assign read_row = $clog2(LargeDepth)'(read_address);

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_row),
          .rdata_out(read_padded[tile*LargeWidth+:LargeWidth]),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_row),
          .wdata_in (write_padded[tile*LargeWidth+:LargeWidth])
      );
    end
  end else begin : g_unsupported
    // Refuse shapes that have no macro, rather than build a large flop array
    $error("chd_ram_2p: no macro for %0d x %0d bits", Depth, Width);
  end

endmodule
