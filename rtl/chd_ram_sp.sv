// Single-port RAM wrapper

module chd_ram_sp #(
    parameter int Depth = 64,
    parameter int Width = 32,
    localparam int AddressWidth = $clog2(Depth)
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write,
    input  logic [AddressWidth-1:0] address,
    input  logic [       Width-1:0] write_data,
    output logic [       Width-1:0] read_data
);

  localparam int FlopLimitBits = 4096;
  localparam int WideMacroDepth = 64;
  localparam int WideMacroWidth = 256;
  localparam int DeepMacroDepth = 256;
  localparam int DeepMacroWidth = 64;

  if (Depth * Width <= FlopLimitBits) begin : g_flops
    logic [Width-1:0] storage[Depth];

    // Model a one-cycle read
    always_ff @(posedge clk) begin
      if (enable && write) begin
        storage[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= storage[address];
      end
    end
  end else if (Depth == WideMacroDepth) begin : g_wide
    localparam int Tiles = (Width + WideMacroWidth - 1) / WideMacroWidth;
    logic [Tiles*WideMacroWidth-1:0] write_padded;
    logic [Tiles*WideMacroWidth-1:0] read_padded;

    assign write_padded = (Tiles * WideMacroWidth)'(write_data);
    assign read_data = read_padded[Width-1:0];

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (write_padded[tile*WideMacroWidth+:WideMacroWidth]),
          .rd_out (read_padded[tile*WideMacroWidth+:WideMacroWidth])
      );
    end
  end else if (Depth == DeepMacroDepth) begin : g_deep
    localparam int Tiles = (Width + DeepMacroWidth - 1) / DeepMacroWidth;
    logic [Tiles*DeepMacroWidth-1:0] write_padded;
    logic [Tiles*DeepMacroWidth-1:0] read_padded;

    assign write_padded = (Tiles * DeepMacroWidth)'(write_data);
    assign read_data = read_padded[Width-1:0];

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (write_padded[tile*DeepMacroWidth+:DeepMacroWidth]),
          .rd_out (read_padded[tile*DeepMacroWidth+:DeepMacroWidth])
      );
    end
  end else begin : g_unsupported
    // Refuse shapes that have no macro, rather than build a large flop array
    $error("chd_ram_sp: no macro for %0d x %0d bits", Depth, Width);
  end

endmodule
