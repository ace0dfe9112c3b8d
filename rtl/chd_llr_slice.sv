// Demapper slice

module chd_llr_slice
  import chd_pkg::*;
#(
    localparam int ScaleWidth = 20
) (
    input  logic                          clk,
    input  symbol_t [      Pols-1:0]      symbol_s1,
    input  logic                          mask_s1,
    input  mode_t                         mode_s1,
    input  logic    [ScaleWidth-1:0]      scale_s1,
    input  mode_t                         mode_s3,
    input  mode_t                         mode_s4,
    output llr_t    [      Pols-1:0][3:0] llr_s5
);

  localparam int MagnitudeBits = EqWidth;
  localparam int HalfScale = ScaleWidth / 2;
  localparam int PartialWidth = MagnitudeBits + HalfScale;
  localparam int UpperWidth = PartialWidth + 2;
  localparam int LlrMax = (1 << (LlrWidth - 1)) - 1;
  localparam int ShiftQpsk = 17;
  localparam int Shift16qam = 18;
  localparam int TwoUnits = 2 * QamUnit;

  typedef logic [MagnitudeBits-1:0] magnitude_t;
  typedef logic [PartialWidth-1:0] partial_t;
  typedef logic signed [UpperWidth-1:0] upper_t;

  typedef struct packed {
    logic negative;
    magnitude_t magnitude;
  } metric_t;

  metric_t [Pols-1:0][3:0] metric_s2;
  logic mask_s2;
  logic mask_s3;
  logic mask_s4;
  logic [ScaleWidth-1:0] scale_s2;
  logic [Pols-1:0][3:0] negative_s3;
  logic [Pols-1:0][3:0] negative_s4;
  partial_t [Pols-1:0][3:0] low_s3;
  partial_t [Pols-1:0][3:0] high_s3;
  upper_t [Pols-1:0][3:0] rounded_s4;

  // Form each metric as sign and magnitude. The magnitude of a negative
  // component comes from its complement (~x = -x - 1), so that every case is
  // one add of a constant.
  function automatic metric_t sign_metric(input logic signed [EqWidth-1:0] x);
    magnitude_t flipped;
    flipped = magnitude_t'(~x);
    if (x > EqWidth'(TwoUnits)) return '{1'b0, (magnitude_t'(x) << 1) - magnitude_t'(TwoUnits)};
    if (x >= 0) return '{1'b0, magnitude_t'(x)};
    if (x < -EqWidth'(TwoUnits)) return '{1'b1, (flipped << 1) - magnitude_t'(TwoUnits - 2)};
    return '{1'b1, flipped + 1'b1};
  endfunction

  function automatic metric_t level_metric(input logic signed [EqWidth-1:0] x);
    magnitude_t flipped;
    flipped = magnitude_t'(~x);
    if (x >= EqWidth'(TwoUnits)) return '{1'b0, magnitude_t'(x) - magnitude_t'(TwoUnits)};
    if (x >= 0) return '{1'b1, magnitude_t'(TwoUnits) - magnitude_t'(x)};
    if (x <= -EqWidth'(TwoUnits)) return '{1'b0, flipped - magnitude_t'(TwoUnits - 1)};
    return '{1'b1, magnitude_t'(TwoUnits - 1) - flipped};
  endfunction

  function automatic metric_t plain_metric(input logic signed [EqWidth-1:0] x);
    if (x >= 0) return '{1'b0, magnitude_t'(x)};
    return '{1'b1, magnitude_t'(~x) + 1'b1};
  endfunction

  // Register the metrics with a copy of the scale in every slice, because one
  // shared register would drive all multipliers of the beat
  always_ff @(posedge clk) begin
    mask_s2  <= mask_s1;
    scale_s2 <= scale_s1;
    for (int pol = 0; pol < Pols; pol++) begin
      if (mode_s1 == Mode16qam) begin
        metric_s2[pol][0] <= sign_metric(symbol_s1[pol].re);
        metric_s2[pol][1] <= sign_metric(symbol_s1[pol].im);
        metric_s2[pol][2] <= level_metric(symbol_s1[pol].re);
        metric_s2[pol][3] <= level_metric(symbol_s1[pol].im);
      end else begin
        metric_s2[pol][0] <= plain_metric(symbol_s1[pol].re);
        metric_s2[pol][1] <= plain_metric(symbol_s1[pol].im);
        metric_s2[pol][2] <= '0;
        metric_s2[pol][3] <= '0;
      end
    end
  end

  // Multiply by scale halves
  always_ff @(posedge clk) begin
    mask_s3 <= mask_s2;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        low_s3[pol][position] <= metric_s2[pol][position].magnitude * scale_s2[HalfScale-1:0];
        high_s3[pol][position] <= metric_s2[pol][position].magnitude
            * scale_s2[ScaleWidth-1:HalfScale];
        negative_s3[pol][position] <= metric_s2[pol][position].negative;
      end
    end
  end

  // Add the partial products and half an LSB above the low half of the
  // product. A negative metric adds the complements of both parts plus one
  // more, which yields the rounded result already negated.
  always_ff @(posedge clk) begin
    mask_s4 <= mask_s3;
    negative_s4 <= negative_s3;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        upper_t high;
        upper_t low;
        upper_t half;
        high = upper_t'(high_s3[pol][position]);
        low = upper_t'(low_s3[pol][position][PartialWidth-1:HalfScale]);
        half = (mode_s3 == Mode16qam) ? upper_t'(1) << (Shift16qam - 1 - HalfScale)
            : upper_t'(1) << (ShiftQpsk - 1 - HalfScale);
        if (negative_s3[pol][position]) begin
          high = ~high;
          low  = ~low;
        end
        rounded_s4[pol][position] <= high + low + half + upper_t'(negative_s3[pol][position]);
      end
    end
  end

  // Shift, saturate, apply zero rule
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int position = 0; position < 4; position++) begin
        upper_t shifted;
        logic   negative;
        logic   high_ones;
        logic   high_zeros;
        negative = negative_s4[pol][position];
        shifted = (mode_s4 == Mode16qam) ? rounded_s4[pol][position] >>> (Shift16qam - HalfScale)
            : rounded_s4[pol][position] >>> (ShiftQpsk - HalfScale);
        high_ones = &shifted[UpperWidth-1:LlrWidth-1];
        high_zeros = ~|shifted[UpperWidth-1:LlrWidth-1];
        if (!mask_s4 || (mode_s4 != Mode16qam && position >= 2)) begin
          llr_s5[pol][position] <= '0;
        end else if (shifted == '0) begin
          llr_s5[pol][position] <= negative ? '1 : LlrWidth'(1);
        end else if (negative && (!high_ones || shifted[LlrWidth-2:0] == '0)) begin
          llr_s5[pol][position] <= LlrWidth'(-LlrMax);
        end else if (!negative && !high_zeros) begin
          llr_s5[pol][position] <= LlrWidth'(LlrMax);
        end else begin
          llr_s5[pol][position] <= LlrWidth'(shifted);
        end
      end
    end
  end

endmodule
