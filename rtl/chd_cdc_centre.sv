// Matched-filter band centring

module chd_cdc_centre
  import chd_pkg::*;
  import chd_cdc_table_pkg::*;
#(
    parameter  int Points    = 64,
    localparam int ShiftBits = $clog2(Points) - 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic  centre_enable,
    input logic  beat_valid,
    input freq_t freq,

    output logic [Points-1:0][11:0] magnitude
);

  localparam int PointsLog2 = $clog2(Points);
  localparam int Range = Points / 16;
  localparam int BinWidth = PointsLog2;
  localparam int RoundShift = FreqWidth + 1 - PointsLog2;

  // Sample the frequency once per beat
  freq_t freq_c1;
  logic signed [BinWidth-1:0] bins_c2;
  logic [ShiftBits-1:0] offset_c3;
  logic signed [FreqWidth:0] rounded;
  logic in_range;

  assign rounded  = (FreqWidth + 1)'(freq_c1) + (FreqWidth + 1)'(1 << (RoundShift - 1));
  assign in_range = bins_c2[BinWidth-1:ShiftBits-1] == '0 || bins_c2[BinWidth-1:ShiftBits-1] == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_c1   <= '0;
      bins_c2   <= '0;
      offset_c3 <= ShiftBits'(Range);
    end else if (clear) begin
      freq_c1   <= '0;
      bins_c2   <= '0;
      offset_c3 <= ShiftBits'(Range);
    end else begin
      if (beat_valid) begin
        freq_c1 <= centre_enable ? freq : '0;
      end

      bins_c2 <= BinWidth'(rounded >>> RoundShift);

      // Clamp to -Range .. Range - 1 and add Range by inverting the sign
      if (in_range) begin
        offset_c3 <= {~bins_c2[ShiftBits-1], bins_c2[ShiftBits-2:0]};
      end else begin
        offset_c3 <= bins_c2[BinWidth-1] ? '0 : '1;
      end
    end
  end

  // Carry the offset beside the shifter stages
  logic [ShiftBits-1:0] offset_stage[ShiftBits];

  assign offset_stage[0] = offset_c3;

  for (genvar stage = 1; stage < ShiftBits; stage++) begin : g_offset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offset_stage[stage] <= ShiftBits'(Range);
      end else if (clear) begin
        offset_stage[stage] <= ShiftBits'(Range);
      end else begin
        offset_stage[stage] <= offset_stage[stage-1];
      end
    end
  end

  // Rotate the table by one power of two per stage
  logic [ShiftBits:0][Points-1:0][11:0] table_stage;

  for (genvar bin = 0; bin < Points; bin++) begin : g_base
    assign table_stage[0][bin] = cdc_bin_magnitude(Points, bin + Range);
  end

  for (genvar stage = 1; stage <= ShiftBits; stage++) begin : g_stage
    localparam int Distance = 1 << (stage - 1);

    for (genvar bin = 0; bin < Points; bin++) begin : g_bin
      localparam int Source = (bin - Distance + Points) % Points;

      if (cdc_magnitude_flat(Points, bin + Range, 1 << stage)) begin : g_flat
        assign table_stage[stage][bin] = cdc_bin_magnitude(Points, bin + Range);
      end else begin : g_shift
        always_ff @(posedge clk) begin
          table_stage[stage][bin] <= offset_stage[stage-1][stage-1]
              ? table_stage[stage-1][Source] : table_stage[stage-1][bin];
        end
      end
    end
  end

  // Hold the applied table, centred after a reset
  for (genvar bin = 0; bin < Points; bin++) begin : g_applied
    localparam logic [11:0] Centred = cdc_bin_magnitude(Points, bin);

    if (cdc_magnitude_flat(Points, bin + Range, 1 << ShiftBits)) begin : g_flat
      assign magnitude[bin] = Centred;
    end else begin : g_register
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          magnitude[bin] <= Centred;
        end else if (clear) begin
          magnitude[bin] <= Centred;
        end else begin
          magnitude[bin] <= table_stage[ShiftBits][bin];
        end
      end
    end
  end

endmodule
