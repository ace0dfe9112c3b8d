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

    input logic signed [ShiftBits-1:0] centre,

    output logic [Points-1:0][11:0] magnitude
);

  localparam int Range = Points / 16;

  // Invert the sign bit to add Range to the signed centre, because Range is half the span
  // of the offset.
  logic [ShiftBits-1:0] offset_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_c1 <= ShiftBits'(Range);
    end else if (clear) begin
      offset_c1 <= ShiftBits'(Range);
    end else begin
      offset_c1 <= {~centre[ShiftBits-1], centre[ShiftBits-2:0]};
    end
  end

  // Carry offset beside shifter
  logic [ShiftBits-1:0] offset_stage[ShiftBits];

  assign offset_stage[0] = offset_c1;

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

  // Rotate the magnitude table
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

  // Send the table to the bins, which register it
  for (genvar bin = 0; bin < Points; bin++) begin : g_applied
    assign magnitude[bin] = table_stage[ShiftBits][bin];
  end

endmodule
