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

  logic signed [Pols-1:0][3:0][MetricBits-1:0] metric_s2;
  logic mask_s2;
  logic mask_s3;
  logic mask_s4;
  logic signed [Pols-1:0][3:0][PartialWidth-1:0] low_s3;
  logic signed [Pols-1:0][3:0][PartialWidth-1:0] high_s3;
  logic signed [Pols-1:0][3:0][ProductWidth-1:0] product_s4;

  // Compute the max-log metric of each bit position
  function automatic logic signed [MetricBits-1:0] sign_metric(input logic signed [EqWidth-1:0] x);
    logic signed [MetricBits-1:0] wide;
    wide = MetricBits'(x);
    if (wide > TwoUnits) return (wide <<< 1) - TwoUnits;
    if (wide < -TwoUnits) return (wide <<< 1) + TwoUnits;
    return wide;
  endfunction

  function automatic logic signed [MetricBits-1:0] level_metric(input logic signed [EqWidth-1:0] x);
    logic signed [MetricBits-1:0] wide;
    wide = MetricBits'(x);
    if (wide < 0) wide = -wide;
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

  // Multiply by the two halves of the scale, with casts because element selects are unsigned
  always_ff @(posedge clk) begin
    mask_s3 <= mask_s2;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        low_s3[pol][position] <= $signed(
            metric_s2[pol][position]
        ) * $signed(
            {1'b0, scale_s2[HalfScale-1:0]}
        );
        high_s3[pol][position] <= $signed(
            metric_s2[pol][position]
        ) * $signed(
            {1'b0, scale_s2[ScaleWidth-1:HalfScale]}
        );
      end
    end
  end

  // Add the partial products
  always_ff @(posedge clk) begin
    mask_s4 <= mask_s3;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        product_s4[pol][position] <= (ProductWidth'($signed(high_s3[pol][position])) <<<
                                      HalfScale) + ProductWidth'($signed(low_s3[pol][position]));
      end
    end
  end

  // Round, saturate and keep the hard-decision sign
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        logic signed [ProductWidth-1:0] product;
        logic [ProductWidth-1:0] magnitude;
        logic [ProductWidth-1:0] rounded;
        logic [LlrWidth-2:0] clipped;
        product   = product_s4[pol][position];
        magnitude = product < 0 ? ProductWidth'(-product) : ProductWidth'(product);
        if (mode_s4 == Mode16qam) begin
          rounded = (magnitude + (ProductWidth'(1) << 17)) >> 18;
        end else begin
          rounded = (magnitude + (ProductWidth'(1) << 16)) >> 17;
        end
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
