// FFT constant twiddle multiplier slice

module chd_fft_twiddle #(
    parameter int Width = 14,
    parameter int CoefFracBits = 15,
    parameter int CoefRe = 0,
    parameter int CoefIm = 0,
    parameter int SplitBits = 8
) (
    input logic clk,
    input logic pre_enable,
    input logic product_enable,
    input logic sum_enable,
    input logic signed [Width-1:0] in_re,
    input logic signed [Width-1:0] in_im,
    output logic signed [Width-1:0] out_re_q,
    output logic signed [Width-1:0] out_im_q,
    output logic saturated_q
);

  // Three real products (x = a + jb, w = c + jd):
  //   k1 = c(a + b), k2 = a(d - c), k3 = b(c + d), re = k1 - k3, im = k1 + k2
  localparam int K1 = CoefRe;
  localparam int K2 = CoefIm - CoefRe;
  localparam int K3 = CoefRe + CoefIm;

  // Split constants for two-stage products
  localparam int LowMask = (1 << SplitBits) - 1;
  localparam int K1High = K1 >>> SplitBits;
  localparam int K2High = K2 >>> SplitBits;
  localparam int K3High = K3 >>> SplitBits;
  localparam int K1Low = K1 & LowMask;
  localparam int K2Low = K2 & LowMask;
  localparam int K3Low = K3 & LowMask;

  localparam int PreWidth = Width + 1;
  localparam int HighWidth = PreWidth + CoefFracBits + 2 - SplitBits;
  localparam int LowWidth = PreWidth + SplitBits + 1;
  localparam int FullWidth = PreWidth + CoefFracBits + 2;
  localparam int RoundWidth = FullWidth - CoefFracBits;

  typedef logic signed [HighWidth-1:0] high_t;
  typedef logic signed [LowWidth-1:0] low_t;
  typedef logic signed [FullWidth-1:0] full_t;

  localparam high_t K1HighConst = high_t'(K1High);
  localparam high_t K2HighConst = high_t'(K2High);
  localparam high_t K3HighConst = high_t'(K3High);
  localparam low_t K1LowConst = low_t'(K1Low);
  localparam low_t K2LowConst = low_t'(K2Low);
  localparam low_t K3LowConst = low_t'(K3Low);
  localparam low_t RoundBias = low_t'(1 << (CoefFracBits - 1));

  logic signed [PreWidth-1:0] pre_sum_q;
  logic signed [Width-1:0] pre_re_q;
  logic signed [Width-1:0] pre_im_q;
  high_t k1_high_q;
  high_t k2_high_q;
  high_t k3_high_q;
  low_t k1_low_q;
  low_t k2_low_q;
  low_t k3_low_q;
  // The fraction bits only carry into the rounded result
  /* verilator lint_off UNUSEDSIGNAL */
  full_t re_full;
  full_t im_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RoundWidth-1:0] re_round;
  logic signed [RoundWidth-1:0] im_round;
  logic signed [Width-1:0] re_clipped;
  logic signed [Width-1:0] im_clipped;
  logic re_saturated;
  logic im_saturated;

  // Pre-add the operands
  always_ff @(posedge clk) begin
    if (pre_enable) begin
      pre_sum_q <= PreWidth'(in_re) + PreWidth'(in_im);
      pre_re_q  <= in_re;
      pre_im_q  <= in_im;
    end
  end

  // Partial products, rounding bias folded into k1
  always_ff @(posedge clk) begin
    if (product_enable) begin
      k1_high_q <= high_t'(pre_sum_q) * K1HighConst;
      k2_high_q <= high_t'(pre_re_q) * K2HighConst;
      k3_high_q <= high_t'(pre_im_q) * K3HighConst;
      k1_low_q  <= low_t'(pre_sum_q) * K1LowConst + RoundBias;
      k2_low_q  <= low_t'(pre_re_q) * K2LowConst;
      k3_low_q  <= low_t'(pre_im_q) * K3LowConst;
    end
  end

  // Combine, round and saturate
  assign re_full = ((full_t'(k1_high_q) - full_t'(k3_high_q)) <<< SplitBits)
      + full_t'(k1_low_q) - full_t'(k3_low_q);
  assign im_full = ((full_t'(k1_high_q) + full_t'(k2_high_q)) <<< SplitBits)
      + full_t'(k1_low_q) + full_t'(k2_low_q);
  assign re_round = re_full[FullWidth-1:CoefFracBits];
  assign im_round = im_full[FullWidth-1:CoefFracBits];

  // Saturate to the output width
  localparam logic signed [Width-1:0] Max = $signed({1'b0, {(Width - 1) {1'b1}}});
  localparam logic signed [Width-1:0] Min = $signed({1'b1, {(Width - 1) {1'b0}}});

  function automatic logic [Width:0] saturate(logic signed [RoundWidth-1:0] value);
    logic [RoundWidth-Width:0] head;
    logic saturated;
    head = value[RoundWidth-1:Width-1];
    saturated = !((&head) || !(|head));
    if (!saturated) begin
      return {1'b0, value[Width-1:0]};
    end else if (value[RoundWidth-1]) begin
      return {1'b1, Min};
    end
    return {1'b1, Max};
  endfunction

  assign {re_saturated, re_clipped} = saturate(re_round);
  assign {im_saturated, im_clipped} = saturate(im_round);

  always_ff @(posedge clk) begin
    if (sum_enable) begin
      out_re_q <= re_clipped;
      out_im_q <= im_clipped;
      saturated_q <= re_saturated || im_saturated;
    end
  end

endmodule
