// Two-stage signed multiplier

module chd_tr_mul #(
    parameter int WidthA = 16,
    parameter int WidthB = 16,
    localparam int WidthProduct = WidthA + WidthB
) (
    input  logic                           clk,
    input  logic                           enable_s1,
    input  logic                           enable_s2,
    input  logic signed [      WidthA-1:0] operand_a,
    input  logic signed [      WidthB-1:0] operand_b,
    output logic signed [WidthProduct-1:0] product_s2
);

  localparam int LowBits = WidthB / 2;
  localparam int HighBits = WidthB - LowBits;

  logic signed [WidthA+LowBits:0] partial_low_s1;
  logic signed [WidthA+HighBits-1:0] partial_high_s1;
  logic signed [LowBits:0] operand_b_low;
  logic signed [HighBits-1:0] operand_b_high;

  // Split the second operand
  assign operand_b_low  = $signed({1'b0, operand_b[LowBits-1:0]});
  assign operand_b_high = operand_b[WidthB-1:LowBits];

  // Form partial products
  always_ff @(posedge clk) begin
    if (enable_s1) begin
      partial_low_s1  <= operand_a * operand_b_low;
      partial_high_s1 <= operand_a * operand_b_high;
    end
  end

  // Add the partial products
  always_ff @(posedge clk) begin
    if (enable_s2) begin
      product_s2 <= WidthProduct'(partial_high_s1) * (2 ** LowBits) + WidthProduct'(partial_low_s1);
    end
  end

endmodule
