// Demapper slice for one symbol of both polarizations

module chd_llr_slice
  import chd_pkg::*;
#(
    localparam int ScaleWidth = 20
) (
    input  logic                          clk,
    input  symbol_t [      Pols-1:0]      symbol_s1,
    input  logic                          mask_s1,
    input  mode_t                         mode_s1,
    input  logic    [ScaleWidth-1:0]      scale_s2,
    input  mode_t                         mode_s4,
    output llr_t    [      Pols-1:0][3:0] llr_s5
);

  localparam int MetricBits = EqWidth + 1;
  localparam int HalfScale = ScaleWidth / 2;
  localparam int PartialWidth = MetricBits + HalfScale + 1;
  localparam int ProductWidth = MetricBits + ScaleWidth + 1;
  localparam int LlrMax = (1 << (LlrWidth - 1)) - 1;
  localparam logic signed [MetricBits-1:0] TwoUnits = MetricBits'(2 * QamUnit);

  typedef logic signed [MetricBits-1:0] bit_metric_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  bit_metric_t [Pols-1:0][3:0] metric_s2;
  logic mask_s2;
  logic mask_s3;
  logic mask_s4;
  logic signed [HalfScale:0] low_scale;
  logic signed [HalfScale:0] high_scale;
  partial_t [Pols-1:0][3:0] low_s3;
  partial_t [Pols-1:0][3:0] high_s3;
  product_t [Pols-1:0][3:0] product_s4;

  assign low_scale  = {1'b0, scale_s2[HalfScale-1:0]};
  assign high_scale = {1'b0, scale_s2[ScaleWidth-1:HalfScale]};

  // Compute the max-log metric of each bit position
  function automatic logic signed [MetricBits-1:0] sign_metric(input logic signed [EqWidth-1:0] x);
    logic signed [MetricBits-1:0] wide;
    wide = MetricBits'(x);
    if (wide > TwoUnits) return (wide <<< 1) - TwoUnits;
    if (wide < -TwoUnits) return (wide <<< 1) + TwoUnits;
    return wide;
  endfunction

  // Fold the negation of a negative component into the one subtraction
  function automatic logic signed [MetricBits-1:0] level_metric(input logic signed [EqWidth-1:0] x);
    logic signed [MetricBits-1:0] wide;
    wide = MetricBits'(x);
    if (wide < 0) return ~wide - (TwoUnits - 1'b1);
    return wide - TwoUnits;
  endfunction

  always_ff @(posedge clk) begin
    mask_s2 <= mask_s1;
    for (int pol = 0; pol < Pols; pol++) begin
      if (mode_s1 == Mode16qam) begin
        metric_s2[pol][0] <= sign_metric(symbol_s1[pol].re);
        metric_s2[pol][1] <= sign_metric(symbol_s1[pol].im);
        metric_s2[pol][2] <= level_metric(symbol_s1[pol].re);
        metric_s2[pol][3] <= level_metric(symbol_s1[pol].im);
      end else begin
        metric_s2[pol][0] <= MetricBits'(symbol_s1[pol].re);
        metric_s2[pol][1] <= MetricBits'(symbol_s1[pol].im);
        metric_s2[pol][2] <= '0;
        metric_s2[pol][3] <= '0;
      end
    end
  end

  // Multiply by the two halves of the scale
  always_ff @(posedge clk) begin
    mask_s3 <= mask_s2;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        low_s3[pol][position]  <= metric_s2[pol][position] * low_scale;
        high_s3[pol][position] <= metric_s2[pol][position] * high_scale;
      end
    end
  end

  // Add the partial products
  always_ff @(posedge clk) begin
    mask_s4 <= mask_s3;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        product_s4[pol][position] <= (product_t'(high_s3[pol][position]) <<< HalfScale)
            + product_t'(low_s3[pol][position]);
      end
    end
  end

  // Round the magnitude in one addition, saturate and keep the hard-decision sign
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        logic signed [ProductWidth-1:0] product;
        logic [ProductWidth-1:0] operand;
        logic [ProductWidth-1:0] half;
        logic [ProductWidth-1:0] rounded;
        logic [LlrWidth-2:0] clipped;
        product = product_s4[pol][position];
        half = (mode_s4 == Mode16qam) ? ProductWidth'(1) << 17 : ProductWidth'(1) << 16;
        operand = product < 0 ? ~product : product;
        rounded = operand + half + ProductWidth'(product < 0);
        rounded = (mode_s4 == Mode16qam) ? rounded >> 18 : rounded >> 17;
        if (rounded > ProductWidth'(LlrMax)) begin
          clipped = (LlrWidth - 1)'(LlrMax);
        end else if (rounded == '0) begin
          clipped = (LlrWidth - 1)'(1);
        end else begin
          clipped = rounded[LlrWidth-2:0];
        end
        if (!mask_s4 || (mode_s4 != Mode16qam && position >= 2)) begin
          llr_s5[pol][position] <= '0;
        end else if (product < 0) begin
          llr_s5[pol][position] <= -$signed({1'b0, clipped});
        end else begin
          llr_s5[pol][position] <= $signed({1'b0, clipped});
        end
      end
    end
  end

endmodule
