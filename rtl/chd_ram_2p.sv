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
  localparam int LargestDepth = 128;

  // Macro shape for the depth: 32 x 46, 64 x 64 or 128 x 64
  localparam int MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int MacroWidth = (Depth <= 32) ? 46 : 64;
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Tiles = (Width + MacroWidth - 1) / MacroWidth;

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
  end else if (Depth <= LargestDepth) begin : g_macros
    logic [ Tiles*MacroWidth-1:0] write_padded;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last tile are never read
    logic [ Tiles*MacroWidth-1:0] read_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MacroAddressWidth-1:0] write_row;
    logic [MacroAddressWidth-1:0] read_row;

    assign write_padded = (Tiles * MacroWidth)'(write_data);
    assign read_data = read_padded[Width-1:0];
    assign write_row = MacroAddressWidth'(write_address);
    assign read_row = MacroAddressWidth'(read_address);

    // Tile the width
    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      if (MacroDepth == 32) begin : g_small
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(read_padded[tile*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (write_padded[tile*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 64) begin : g_medium
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(read_padded[tile*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (write_padded[tile*MacroWidth+:MacroWidth])
        );
      end else begin : g_large
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(read_padded[tile*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (write_padded[tile*MacroWidth+:MacroWidth])
        );
      end
    end
  end else begin : g_unsupported
    // Refuse shapes that have no macro, rather than build a large flop array
    $error("chd_ram_2p: no macro for %0d x %0d bits", Depth, Width);
  end

endmodule
