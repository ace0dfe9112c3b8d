// Gradient terms for one symbol

module chd_mimo_gradient_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          enable,
    input  logic [   Pols-1:0][   ErrorWidth-1:0]                         error_re,
    input  logic [   Pols-1:0][   ErrorWidth-1:0]                         error_im,
    input  logic [   Pols-1:0][ErrorSumWidth-1:0]                         error_sum,
    input  logic [   Pols-1:0][         Pols-1:0][Taps-1:0][XgWidth-1:0] sample_re,
    input  logic [   Pols-1:0][         Pols-1:0][Taps-1:0][  XgWidth:0] sample_nsum,
    input  logic [   Pols-1:0][         Pols-1:0][Taps-1:0][  XgWidth:0] sample_diff,
    output logic [Filters-1:0][         Taps-1:0][GradientSliceWidth-1:0] sum_re,
    output logic [Filters-1:0][         Taps-1:0][GradientSliceWidth-1:0] carry_re,
    output logic [Filters-1:0][         Taps-1:0][GradientSliceWidth-1:0] sum_im,
    output logic [Filters-1:0][         Taps-1:0][GradientSliceWidth-1:0] carry_im
);

  localparam int Width = GradientSliceWidth;
  localparam int UDigits = booth_digits(XgWidth);
  localparam int SumDigits = booth_digits(XgWidth + 1);
  localparam int Operands = UDigits + SumDigits + 2;

  // Bias every term by 2^(Width - 1), a multiple of 2^GradientTermWidth, so that all operands
  // are positive and no carry leaves the tree. The 2P biases vanish in the beat gradient sum.
  localparam longint Bias = longint'(1) << (Width - 1);
  localparam longint Offset = booth_offset(XgWidth, ErrorSumWidth) +
      booth_offset(XgWidth + 1, ErrorWidth);
  localparam logic [Width-1:0] Constant = Width'(Bias - Offset);

  if ((Offset > Bias) || (Bias < (longint'(1) << (GradientTermWidth - 1))) ||
      (Bias + (longint'(1) << (GradientTermWidth - 1)) > (longint'(1) << Width))) begin : g_bias
    $error("chd_mimo_gradient_slice: bias does not cover the row offsets in %0d bits", Width);
  end

  // Form e times conj(xg) per filter and tap
  for (genvar out_pol = 0; out_pol < Pols; out_pol++) begin : g_out_pol
    for (genvar in_pol = 0; in_pol < Pols; in_pol++) begin : g_in_pol
      for (genvar index = 0; index < Taps; index++) begin : g_tap
        localparam int Filter = 2 * out_pol + in_pol;

        logic [UDigits-1:0][Width-1:0] k1_row;
        logic [SumDigits-1:0][Width-1:0] k2_row;
        logic [SumDigits-1:0][Width-1:0] k3_row;
        logic k1_last;
        logic k2_last;
        logic k3_last;
        logic [Operands-1:0][Width-1:0] operand_re;
        logic [Operands-1:0][Width-1:0] operand_im;

        // k1 = u(er + ei)
        chd_mimo_booth #(
            .MultiplierWidth  (XgWidth),
            .MultiplicandWidth(ErrorSumWidth),
            .Width            (Width)
        ) u_k1 (
            .multiplier  (sample_re[out_pol][in_pol][index]),
            .multiplicand(error_sum[out_pol]),
            .row         (k1_row),
            .last_negate (k1_last)
        );

        // k2 = er(-u - v)
        chd_mimo_booth #(
            .MultiplierWidth  (XgWidth + 1),
            .MultiplicandWidth(ErrorWidth),
            .Width            (Width)
        ) u_k2 (
            .multiplier  (sample_nsum[out_pol][in_pol][index]),
            .multiplicand(error_re[out_pol]),
            .row         (k2_row),
            .last_negate (k2_last)
        );

        // k3 = ei(v - u)
        chd_mimo_booth #(
            .MultiplierWidth  (XgWidth + 1),
            .MultiplicandWidth(ErrorWidth),
            .Width            (Width)
        ) u_k3 (
            .multiplier  (sample_diff[out_pol][in_pol][index]),
            .multiplicand(error_im[out_pol]),
            .row         (k3_row),
            .last_negate (k3_last)
        );

        // Real part k1 + k3, imaginary part k1 + k2
        always_comb begin
          for (int digit = 0; digit < UDigits; digit++) begin
            operand_re[digit] = k1_row[digit];
            operand_im[digit] = k1_row[digit];
          end
          for (int digit = 0; digit < SumDigits; digit++) begin
            operand_re[UDigits+digit] = k3_row[digit];
            operand_im[UDigits+digit] = k2_row[digit];
          end
          operand_re[Operands-2] = (Width'(k1_last) << (2 * UDigits - 2)) +
              (Width'(k3_last) << (2 * SumDigits - 2));
          operand_im[Operands-2] = (Width'(k1_last) << (2 * UDigits - 2)) +
              (Width'(k2_last) << (2 * SumDigits - 2));
          operand_re[Operands-1] = Constant;
          operand_im[Operands-1] = Constant;
        end

        chd_mimo_csa_tree #(
            .Operands      (Operands),
            .Width         (Width),
            .LevelsPerStage(csa_levels(Operands))
        ) u_tree_re (
            .clk         (clk),
            .level_enable(enable),
            .operand     (operand_re),
            .sum_vector  (sum_re[Filter][index]),
            .carry_vector(carry_re[Filter][index])
        );

        chd_mimo_csa_tree #(
            .Operands      (Operands),
            .Width         (Width),
            .LevelsPerStage(csa_levels(Operands))
        ) u_tree_im (
            .clk         (clk),
            .level_enable(enable),
            .operand     (operand_im),
            .sum_vector  (sum_im[Filter][index]),
            .carry_vector(carry_im[Filter][index])
        );
      end
    end
  end

endmodule
