// Butterfly output for one symbol

module chd_mimo_filter_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                                      clk,
    input  logic    [FilterLatency-1:1]                               stage_enable,
    input  sample_t [         Pols-1:0][Taps-1:0]                     window,
    input  logic    [         Pols-1:0][Taps-1:0][SampleSumWidth-1:0] window_sum,
    input  tap_t    [         Pols-1:0][Taps-1:0]                     tap,
    input  logic    [         Pols-1:0][Taps-1:0][   TapSumWidth-1:0] tap_sum,
    input  logic    [         Pols-1:0][Taps-1:0][   TapSumWidth-1:0] tap_diff,
    output symbol_t                                                   symbol
);

  localparam int Products = Pols * Taps;
  localparam int SumDigits = booth_digits(SampleSumWidth);
  localparam int SampleDigits = booth_digits(SampleWidth);
  localparam int TermOperands = SumDigits + SampleDigits + 1;
  localparam int Operands = Products * TermOperands + 1;
  localparam int TreeLevels = csa_levels(Operands);
  localparam int TreeStages = (TreeLevels > FilterFirstLevels) ? 2 : 1;
  localparam int SymbolMax = (1 << (EqWidth - 1)) - 1;
  localparam int ShiftedWidth = FilterSumWidth - FilterRoundBit;

  // Cancel the Booth row offsets and add the rounding half in one constant per tree
  localparam longint TermOffset = booth_offset(SampleSumWidth, TapWidth) +
      booth_offset(SampleWidth, TapSumWidth);
  localparam logic [FilterSumWidth-1:0] Round = FilterSumWidth'(
      (longint'(1) << (FilterRoundBit - 1)) - longint'(Products) * TermOffset);

  // The products take one stage of partial products and first levels and one of the rest
  if (TreeStages != FilterLatency - 2) begin : g_stages
    $error("chd_mimo_filter_slice: tree of %0d stages does not fit the filter latency", TreeStages);
  end

  logic [Operands-1:0][FilterSumWidth-1:0] operand_re;
  logic [Operands-1:0][FilterSumWidth-1:0] operand_im;
  logic [FilterSumWidth-1:0] sum_re;
  logic [FilterSumWidth-1:0] carry_re;
  logic [FilterSumWidth-1:0] sum_im;
  logic [FilterSumWidth-1:0] carry_im;
  logic signed [FilterSumWidth-1:0] total_re;
  logic signed [FilterSumWidth-1:0] total_im;

  function automatic logic signed [EqWidth-1:0] round_saturate(
      logic signed [ShiftedWidth-1:0] shifted);
    if (shifted > ShiftedWidth'(SymbolMax)) begin
      return EqWidth'(SymbolMax);
    end else if (shifted < -ShiftedWidth'(SymbolMax) - 1) begin
      return EqWidth'(-SymbolMax - 1);
    end
    return shifted[EqWidth-1:0];
  endfunction

  // Partial products of k1 = c(a + b), k2 = a(d - c) and k3 = b(c + d)
  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    for (genvar index = 0; index < Taps; index++) begin : g_tap
      localparam int Base = (pol * Taps + index) * TermOperands;

      logic [SumDigits-1:0][FilterSumWidth-1:0] k1_row;
      logic [SampleDigits-1:0][FilterSumWidth-1:0] k2_row;
      logic [SampleDigits-1:0][FilterSumWidth-1:0] k3_row;
      logic k1_last;
      logic k2_last;
      logic k3_last;

      chd_mimo_booth #(
          .MultiplierWidth  (SampleSumWidth),
          .MultiplicandWidth(TapWidth),
          .Width            (FilterSumWidth)
      ) u_k1 (
          .multiplier  (window_sum[pol][index]),
          .multiplicand(tap[pol][index].re),
          .row         (k1_row),
          .last_negate (k1_last)
      );

      chd_mimo_booth #(
          .MultiplierWidth  (SampleWidth),
          .MultiplicandWidth(TapSumWidth),
          .Width            (FilterSumWidth)
      ) u_k2 (
          .multiplier  (window[pol][index].re),
          .multiplicand(tap_diff[pol][index]),
          .row         (k2_row),
          .last_negate (k2_last)
      );

      // Subtract k3 by negating its Booth digits
      chd_mimo_booth #(
          .MultiplierWidth  (SampleWidth),
          .MultiplicandWidth(TapSumWidth),
          .Width            (FilterSumWidth),
          .Negate           (1'b1)
      ) u_k3 (
          .multiplier  (window[pol][index].im),
          .multiplicand(tap_sum[pol][index]),
          .row         (k3_row),
          .last_negate (k3_last)
      );

      // Real part k1 - k3, imaginary part k1 + k2
      for (genvar digit = 0; digit < SumDigits; digit++) begin : g_k1
        assign operand_re[Base+digit] = k1_row[digit];
        assign operand_im[Base+digit] = k1_row[digit];
      end

      for (genvar digit = 0; digit < SampleDigits; digit++) begin : g_k23
        assign operand_re[Base+SumDigits+digit] = k3_row[digit];
        assign operand_im[Base+SumDigits+digit] = k2_row[digit];
      end

      assign operand_re[Base+TermOperands-1] = (FilterSumWidth'(k1_last) << (2 * SumDigits - 2)) +
          (FilterSumWidth'(k3_last) << (2 * SampleDigits - 2));
      assign operand_im[Base+TermOperands-1] = (FilterSumWidth'(k1_last) << (2 * SumDigits - 2)) +
          (FilterSumWidth'(k2_last) << (2 * SampleDigits - 2));
    end
  end

  assign operand_re[Operands-1] = Round;
  assign operand_im[Operands-1] = Round;

  chd_mimo_csa_tree #(
      .Operands      (Operands),
      .Width         (FilterSumWidth),
      .LevelsPerStage(TreeLevels),
      .FirstLevels   (FilterFirstLevels)
  ) u_tree_re (
      .clk         (clk),
      .level_enable(stage_enable[FilterLatency-2:1]),
      .operand     (operand_re),
      .sum_vector  (sum_re),
      .carry_vector(carry_re)
  );

  chd_mimo_csa_tree #(
      .Operands      (Operands),
      .Width         (FilterSumWidth),
      .LevelsPerStage(TreeLevels),
      .FirstLevels   (FilterFirstLevels)
  ) u_tree_im (
      .clk         (clk),
      .level_enable(stage_enable[FilterLatency-2:1]),
      .operand     (operand_im),
      .sum_vector  (sum_im),
      .carry_vector(carry_im)
  );

  // Resolve, round and saturate
  assign total_re = sum_re + carry_re;
  assign total_im = sum_im + carry_im;

  always_ff @(posedge clk) begin
    if (stage_enable[FilterLatency-1]) begin
      symbol.re <= round_saturate(ShiftedWidth'(total_re >>> FilterRoundBit));
      symbol.im <= round_saturate(ShiftedWidth'(total_im >>> FilterRoundBit));
    end
  end

endmodule
