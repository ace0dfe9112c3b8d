// Band-edge window powers

module chd_cdc_power
  import chd_pkg::*;
#(
    parameter  int Points     = 64,
    parameter  int BlockWidth = 24,
    localparam int CentreBits = $clog2(Points) - 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                                        in_valid,
    input logic signed [      Pols-1:0][Points-1:0][SpectrumWidth-1:0] in_re,
    input logic signed [      Pols-1:0][Points-1:0][SpectrumWidth-1:0] in_im,
    input logic signed [CentreBits-1:0]                                centre,

    output logic                  out_valid,
    output logic [BlockWidth-1:0] out_upper,
    output logic [BlockWidth-1:0] out_lower
);

  localparam int PointsLog2 = $clog2(Points);
  localparam int Region = Points / 4;
  localparam int Span = Points / 16;
  localparam int UpperFirst = Points / 8;
  localparam int LowerFirst = Points - 3 * Points / 8 + 1;
  localparam int PartWidth = 10;
  localparam int DropBits = SpectrumWidth - PartWidth;
  localparam int PowerWidth = 2 * PartWidth;
  localparam int BinWidth = PowerWidth + 1;
  localparam int Levels = (PointsLog2 - 1) / 2;
  localparam int TreeWidth = BinWidth + 2 * Levels;
  localparam int ScaleShift = PointsLog2 - 3;

  function automatic int level_count(input int level);
    int count = Region;
    for (int step = 0; step < level; step++) count = (count + 3) / 4;
    return count;
  endfunction

  // Pick the region bins
  function automatic int region_bin(input int side, input int index);
    return side == 0 ? UpperFirst + index : (LowerFirst + index) % Points;
  endfunction

  logic [Levels+2:0] valid;

  assign valid[0] = in_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid[Levels+2:1] <= '0;
    end else if (clear) begin
      valid[Levels+2:1] <= '0;
    end else begin
      valid[Levels+2:1] <= valid[Levels+1:0];
    end
  end

  // Mark the window bins
  logic [Region-1:0] window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      for (int index = 0; index < Region; index++) begin
        window_q[index] <= (index - int'(centre) >= Span) && (index - int'(centre) < 3 * Span);
      end
    end
  end

  // Square and add parts
  logic [1:0][Region-1:0][Pols-1:0][PowerWidth-1:0] power_p1;

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar index = 0; index < Region; index++) begin : g_index
      localparam int Bin = region_bin(side, index);

      for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
        logic signed [PartWidth-1:0] part_re;
        logic signed [PartWidth-1:0] part_im;
        logic signed [PowerWidth:0] square_re;
        logic signed [PowerWidth:0] square_im;
        logic [PowerWidth-1:0] power;

        assign part_re = in_re[pol][Bin][SpectrumWidth-1:DropBits];
        assign part_im = in_im[pol][Bin][SpectrumWidth-1:DropBits];
        assign square_re = (PowerWidth + 1)'(part_re) * (PowerWidth + 1)'(part_re);
        assign square_im = (PowerWidth + 1)'(part_im) * (PowerWidth + 1)'(part_im);
        assign power = PowerWidth'(square_re + square_im);

        always_ff @(posedge clk) begin
          if (valid[0]) begin
            power_p1[side][index][pol] <= power;
          end
        end
      end
    end
  end

  // Add polarizations inside window
  logic [1:0][Region-1:0][TreeWidth-1:0] bin_p2;

  always_ff @(posedge clk) begin
    if (valid[1]) begin
      for (int side = 0; side < 2; side++) begin
        for (int index = 0; index < Region; index++) begin
          bin_p2[side][index] <= window_q[index] ? TreeWidth'(power_p1[side][index][PolX])
              + TreeWidth'(power_p1[side][index][PolY]) : '0;
        end
      end
    end
  end

  // Sum four nodes per level
  for (genvar side = 0; side < 2; side++) begin : g_tree
    for (genvar level = 0; level <= Levels; level++) begin : g_level
      localparam int Count = level_count(level);
      logic [Count-1:0][TreeWidth-1:0] node;

      if (level == 0) begin : g_leaves
        assign node = bin_p2[side];
      end else begin : g_nodes
        localparam int Below = level_count(level - 1);

        for (genvar index = 0; index < Count; index++) begin : g_node
          logic [TreeWidth-1:0] child_sum;

          always_comb begin
            child_sum = '0;
            for (int child = 4 * index; child < 4 * index + 4; child++) begin
              if (child < Below) child_sum += g_level[level-1].node[child];
            end
          end

          always_ff @(posedge clk) begin
            if (valid[level+1]) begin
              node[index] <= child_sum;
            end
          end
        end
      end
    end
  end

  assign out_valid = valid[Levels+2];
  assign out_upper = BlockWidth'(g_tree[0].g_level[Levels].node[0] >> ScaleShift);
  assign out_lower = BlockWidth'(g_tree[1].g_level[Levels].node[0] >> ScaleShift);

endmodule
