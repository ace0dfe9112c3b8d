// Two-stage signed multiplier

module chd_cdc_mult #(
    parameter  int WidthA   = 14,
    parameter  int WidthB   = 12,
    localparam int LowBits  = WidthA / 2,
    localparam int HighBits = WidthA - LowBits
) (
    input  logic                            clk,
    input  logic                            enable_s1,
    input  logic                            enable_s2,
    input  logic signed [       WidthA-1:0] a,
    input  logic signed [       WidthB-1:0] b,
    output logic signed [WidthA+WidthB-1:0] product_s2
);

  // Multiply in two halves
  logic signed [HighBits+WidthB-1:0] high_s1;
  logic signed [LowBits+WidthB:0] low_s1;

  always_ff @(posedge clk) begin
    if (enable_s1) begin
      high_s1 <= $signed(a[WidthA-1:LowBits]) * b;
      low_s1  <= $signed({1'b0, a[LowBits-1:0]}) * b;
    end
  end

  always_ff @(posedge clk) begin
    if (enable_s2) begin
      product_s2 <= ((WidthA + WidthB)'(high_s1) <<< LowBits) + (WidthA + WidthB)'(low_s1);
    end
  end

endmodule
