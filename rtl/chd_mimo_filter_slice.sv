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
  localparam int TreeLevels = csa_levels(FilterOperands);
  localparam int SymbolMax = (1 << (EqWidth - 1)) - 1;

  // Fold the +1 of every negated k3 and the offsets of the zero-extended products into the
  // rounding constants
  localparam longint SignOffset = longint'(2 * Products) << (FilterProductWidth - 1);
  localparam logic [FilterSumWidth-1:0] RoundRe = FilterSumWidth'(
      (longint'(1) << (FilterRoundBit - 1)) + longint'(Products) - SignOffset);
  localparam logic [FilterSumWidth-1:0] RoundIm = FilterSumWidth'(
      (longint'(1) << (FilterRoundBit - 1)) - SignOffset);

  logic signed [FilterProductWidth-1:0] k1_q[Products];
  logic signed [FilterProductWidth-1:0] k2_q[Products];
  logic signed [FilterProductWidth-1:0] k3_q[Products];
  logic [FilterOperands-1:0][FilterSumWidth-1:0] operand_re;
  logic [FilterOperands-1:0][FilterSumWidth-1:0] operand_im;
  logic [FilterSumWidth-1:0] sum_re;
  logic [FilterSumWidth-1:0] carry_re;
  logic [FilterSumWidth-1:0] sum_im;
  logic [FilterSumWidth-1:0] carry_im;
  logic signed [FilterSumWidth-1:0] total_re;
  logic signed [FilterSumWidth-1:0] total_im;

  localparam int ShiftedWidth = FilterSumWidth - FilterRoundBit;

  function automatic logic signed [EqWidth-1:0] round_saturate(
      logic signed [ShiftedWidth-1:0] shifted);
    if (shifted > ShiftedWidth'(SymbolMax)) begin
      return EqWidth'(SymbolMax);
    end else if (shifted < -ShiftedWidth'(SymbolMax) - 1) begin
      return EqWidth'(-SymbolMax - 1);
    end
    return shifted[EqWidth-1:0];
  endfunction

  // Multiply samples by taps
  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index < Taps; index++) begin
          k1_q[pol*Taps+index] <= $signed(tap[pol][index].re) * $signed(window_sum[pol][index]);
          k2_q[pol*Taps+index] <= $signed(window[pol][index].re) * $signed(tap_diff[pol][index]);
          k3_q[pol*Taps+index] <= $signed(window[pol][index].im) * $signed(tap_sum[pol][index]);
        end
      end
    end
  end

  // Offset the tree operands
  function automatic logic [FilterSumWidth-1:0] offset_product(
      logic [FilterProductWidth-1:0] product);
    return FilterSumWidth'({~product[FilterProductWidth-1], product[FilterProductWidth-2:0]});
  endfunction

  always_comb begin
    for (int term = 0; term < Products; term++) begin
      operand_re[2*term]   = offset_product(k1_q[term]);
      operand_re[2*term+1] = offset_product(~k3_q[term]);
      operand_im[2*term]   = offset_product(k1_q[term]);
      operand_im[2*term+1] = offset_product(k2_q[term]);
    end
    operand_re[FilterOperands-1] = RoundRe;
    operand_im[FilterOperands-1] = RoundIm;
  end

  chd_mimo_csa_tree #(
      .Operands(FilterOperands),
      .Width   (FilterSumWidth)
  ) u_tree_re (
      .clk         (clk),
      .level_enable(stage_enable[TreeLevels+1:2]),
      .operand     (operand_re),
      .sum_vector  (sum_re),
      .carry_vector(carry_re)
  );

  chd_mimo_csa_tree #(
      .Operands(FilterOperands),
      .Width   (FilterSumWidth)
  ) u_tree_im (
      .clk         (clk),
      .level_enable(stage_enable[TreeLevels+1:2]),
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
