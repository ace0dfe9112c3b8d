// One adaptive tap

module chd_mimo_tap
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int GradientWidth = 26,
    parameter int Log2Symbols = 4,
    parameter int ResetRe = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     step_enable,
    input  logic [GradientWidth-1:0] sum_re,
    input  logic [GradientWidth-1:0] carry_re,
    input  logic [GradientWidth-1:0] sum_im,
    input  logic [GradientWidth-1:0] carry_im,
    input  logic [              3:0] mu,
    input  logic                     update,
    input  logic                     load,
    input  tap_t                     load_value,
    output tap_t                     tap,
    output logic [  TapSumWidth-1:0] tap_sum,
    output logic [  TapSumWidth-1:0] tap_diff
);

  localparam int ScaleShift = 11 - Log2Symbols;
  localparam int TopWidth = StepWidth - AccFracBits;
  localparam int NextWidth = StepWidth + 1;
  localparam logic signed [AccWidth-1:0] ResetAcc = AccWidth'(ResetRe) <<< AccFracBits;
  localparam logic signed [TapSumWidth-1:0] ResetSum = TapSumWidth'(ResetRe);
  localparam logic signed [TapSumWidth-1:0] ResetDiff = -TapSumWidth'(ResetRe);

  logic signed [GradientWidth-1:0] gradient_re;
  logic signed [GradientWidth-1:0] gradient_im;
  logic signed [StepWidth-1:0] scaled_re;
  logic signed [StepWidth-1:0] scaled_im;
  logic signed [StepWidth-1:0] step_re_q;
  logic signed [StepWidth-1:0] step_im_q;
  logic signed [AccWidth-1:0] acc_re_q;
  logic signed [AccWidth-1:0] acc_im_q;
  logic signed [TapSumWidth-1:0] tap_sum_q;
  logic signed [TapSumWidth-1:0] tap_diff_q;
  logic signed [NextWidth-1:0] next_re;
  logic signed [NextWidth-1:0] next_im;
  logic overflow;
  logic [AccFracBits:0] fraction_re;
  logic [AccFracBits:0] fraction_im;
  logic carry_frac_re;
  logic carry_frac_im;
  logic signed [TopWidth:0] top_re;
  logic signed [TopWidth:0] top_im;
  logic signed [TapSumWidth-1:0] sum_next;
  logic signed [TapSumWidth-1:0] diff_next;
  logic signed [TapSumWidth-1:0] load_sum;
  logic signed [TapSumWidth-1:0] load_diff;

  // Resolve the beat gradient and scale it by the step size
  assign gradient_re = sum_re + carry_re;
  assign gradient_im = sum_im + carry_im;
  assign scaled_re   = (StepWidth'(gradient_re) <<< ScaleShift) >>> mu;
  assign scaled_im   = (StepWidth'(gradient_im) <<< ScaleShift) >>> mu;

  always_ff @(posedge clk) begin
    if (step_enable) begin
      step_re_q <= scaled_re;
      step_im_q <= scaled_im;
    end
  end

  // Add the step, freezing the tap if either part leaves the accumulator range
  assign next_re = NextWidth'(acc_re_q) + NextWidth'(step_re_q);
  assign next_im = NextWidth'(acc_im_q) + NextWidth'(step_im_q);
  assign overflow = (next_re[NextWidth-1:AccWidth-1] != {(NextWidth - AccWidth + 1){next_re[NextWidth-1]}})
      || (next_im[NextWidth-1:AccWidth-1] != {(NextWidth - AccWidth + 1){next_im[NextWidth-1]}});

  // Form the tap sums from the upper bits and the fraction carries, which is exact unless the
  // accumulator overflows, and then the tap holds anyway
  assign fraction_re = {1'b0, acc_re_q[AccFracBits-1:0]} + {1'b0, step_re_q[AccFracBits-1:0]};
  assign fraction_im = {1'b0, acc_im_q[AccFracBits-1:0]} + {1'b0, step_im_q[AccFracBits-1:0]};
  assign carry_frac_re = fraction_re[AccFracBits];
  assign carry_frac_im = fraction_im[AccFracBits];
  assign top_re = (TopWidth + 1)'(acc_re_q >>> AccFracBits) + (TopWidth + 1)'(step_re_q >>> AccFracBits);
  assign top_im = (TopWidth + 1)'(acc_im_q >>> AccFracBits) + (TopWidth + 1)'(step_im_q >>> AccFracBits);
  assign sum_next = TapSumWidth'(top_re + top_im + carry_frac_re + carry_frac_im);
  assign diff_next = TapSumWidth'(top_im - top_re + carry_frac_im - carry_frac_re);
  assign load_sum = TapSumWidth'($signed(load_value.re)) + TapSumWidth'($signed(load_value.im));
  assign load_diff = TapSumWidth'($signed(load_value.im)) - TapSumWidth'($signed(load_value.re));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q   <= ResetAcc;
      acc_im_q   <= '0;
      tap_sum_q  <= ResetSum;
      tap_diff_q <= ResetDiff;
    end else if (clear) begin
      acc_re_q   <= ResetAcc;
      acc_im_q   <= '0;
      tap_sum_q  <= ResetSum;
      tap_diff_q <= ResetDiff;
    end else if (load) begin
      acc_re_q   <= {load_value.re, AccFracBits'(0)};
      acc_im_q   <= {load_value.im, AccFracBits'(0)};
      tap_sum_q  <= load_sum;
      tap_diff_q <= load_diff;
    end else if (update && !overflow) begin
      acc_re_q   <= next_re[AccWidth-1:0];
      acc_im_q   <= next_im[AccWidth-1:0];
      tap_sum_q  <= sum_next;
      tap_diff_q <= diff_next;
    end
  end

  assign tap.re   = acc_re_q[AccWidth-1:AccFracBits];
  assign tap.im   = acc_im_q[AccWidth-1:AccFracBits];
  assign tap_sum  = tap_sum_q;
  assign tap_diff = tap_diff_q;

endmodule
