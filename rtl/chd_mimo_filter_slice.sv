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

  localparam int Terms = Pols * Taps;
  localparam int SumRows = Terms * SampleSumWidth;
  localparam int SampleRows = Terms * SampleWidth;
  localparam int MergeStage = FilterLatency - 4;
  localparam int ResolveStage = FilterLatency - 3;
  localparam int SaturateStage = FilterLatency - 2;
  localparam int SymbolMax = (1 << (EqWidth - 1)) - 1;
  localparam int ShiftedWidth = FilterSumWidth - FilterRoundBit;

  // Register after the third level and every second one after it, but not after the last,
  // which the merge follows in the same stage
  function automatic logic [31:0] filter_tree_mask(int levels);
    logic [31:0] mask;
    mask = '0;
    for (int level = 2; level < levels - 1; level += 2) begin
      mask[level] = 1'b1;
    end
    return mask;
  endfunction

  // Offset of the rows of one multiply
  function automatic longint row_offset(int multiplicand_width, int multiplier_width);
    return (longint'(1) << (multiplier_width - 1)) -
        (longint'(1) << (multiplicand_width - 1)) * ((longint'(1) << multiplier_width) - 1);
  endfunction

  // Tree registers
  localparam int TreeLevels = csa_levels(SumRows);
  localparam logic [31:0] TreeMask = filter_tree_mask(TreeLevels);
  localparam int TreeStages = csa_registers_below(TreeMask, TreeLevels);

  // Fold the rounding bit and the row offsets into one constant row of the k2 tree and one of
  // the k3 tree. The k3 constant also takes the two ones that complete the negation of its sum.
  localparam longint OffsetK1 = longint'(Terms) * row_offset(TapWidth, SampleSumWidth);
  localparam longint OffsetK23 = longint'(Terms) * row_offset(TapSumWidth, SampleWidth);
  localparam longint RoundHalf = longint'(1) << (FilterRoundBit - 1);
  localparam logic [FilterSumWidth-1:0] ConstantK2 = FilterSumWidth'(
      RoundHalf + OffsetK1 + OffsetK23);
  localparam logic [FilterSumWidth-1:0] ConstantK3 = FilterSumWidth'(
      -(RoundHalf + OffsetK1 - OffsetK23 + 2));

  localparam int SampleLevels = csa_levels(SampleRows + 1);
  localparam bit TreesFit = (TreeStages == MergeStage - 1) && (SampleLevels == TreeLevels);

  if (!TreesFit) begin : g_stage_check
    $error("chd_mimo_filter_slice: the tree stages do not end in the merge stage");
  end

  logic [SumRows-1:0][FilterSumWidth-1:0] k1_row;
  logic [SampleRows:0][FilterSumWidth-1:0] k2_row;
  logic [SampleRows:0][FilterSumWidth-1:0] k3_row;
  logic [FilterSumWidth-1:0] k1_sum;
  logic [FilterSumWidth-1:0] k1_carry;
  logic [FilterSumWidth-1:0] k2_sum;
  logic [FilterSumWidth-1:0] k2_carry;
  logic [FilterSumWidth-1:0] k3_sum;
  logic [FilterSumWidth-1:0] k3_carry;
  logic [1:0][FilterSumWidth-1:0] pair_re_d;
  logic [1:0][FilterSumWidth-1:0] pair_im_d;
  logic [1:0][FilterSumWidth-1:0] pair_re_q;
  logic [1:0][FilterSumWidth-1:0] pair_im_q;
  logic signed [FilterSumWidth-1:0] total_re;
  logic signed [FilterSumWidth-1:0] total_im;
  logic signed [ShiftedWidth-1:0] shifted_re_q;
  logic signed [ShiftedWidth-1:0] shifted_im_q;
  symbol_t symbol_q;

  // Partial product row of a signed multiply. The top bit is inverted, and the whole row for the
  // multiplier's sign bit, so that no row needs sign extension. The constant rows hold the offsets.
  function automatic logic [FilterSumWidth-1:0] partial_row(
      logic [TapSumWidth-1:0] multiplicand, int width, logic select, logic sign_row, int shift);
    logic [TapSumWidth-1:0] used;
    logic [TapSumWidth-1:0] top;
    logic [TapSumWidth-1:0] row;
    used = TapSumWidth'((1 << width) - 1);
    top  = TapSumWidth'(1 << (width - 1));
    row  = ((multiplicand & {TapSumWidth{select}}) ^ (sign_row ? used ^ top : top)) & used;
    return FilterSumWidth'(row) << shift;
  endfunction

  function automatic logic [1:0][FilterSumWidth-1:0] add_3_2(logic [FilterSumWidth-1:0] first,
                                                             logic [FilterSumWidth-1:0] second,
                                                             logic [FilterSumWidth-1:0] third);
    logic [1:0][FilterSumWidth-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  function automatic logic signed [EqWidth-1:0] round_saturate(
      logic signed [ShiftedWidth-1:0] shifted);
    if (shifted > ShiftedWidth'(SymbolMax)) begin
      return EqWidth'(SymbolMax);
    end else if (shifted < -ShiftedWidth'(SymbolMax) - 1) begin
      return EqWidth'(-SymbolMax - 1);
    end
    return shifted[EqWidth-1:0];
  endfunction

  // Form the partial products, rows of equal weight side by side
  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int index = 0; index < Taps; index++) begin
        for (int bit_index = 0; bit_index < SampleSumWidth; bit_index++) begin
          k1_row[bit_index*Terms+pol*Taps+index] = partial_row(
            TapSumWidth'(tap[pol][index].re),
            TapWidth,
            window_sum[pol][index][bit_index],
            bit_index == SampleSumWidth - 1,
            bit_index
          );
        end
        for (int bit_index = 0; bit_index < SampleWidth; bit_index++) begin
          k2_row[bit_index*Terms+pol*Taps+index] = partial_row(
            tap_diff[pol][index],
            TapSumWidth,
            window[pol][index].re[bit_index],
            bit_index == SampleWidth - 1,
            bit_index
          );
          k3_row[bit_index*Terms+pol*Taps+index] = partial_row(
            tap_sum[pol][index],
            TapSumWidth,
            window[pol][index].im[bit_index],
            bit_index == SampleWidth - 1,
            bit_index
          );
        end
      end
    end
    k2_row[SampleRows] = ConstantK2;
    k3_row[SampleRows] = ConstantK3;
  end

  // Sum each product kind over the terms
  chd_mimo_csa_tree #(
      .Operands    (SumRows),
      .Width       (FilterSumWidth),
      .RegisterMask(TreeMask)
  ) u_tree_k1 (
      .clk         (clk),
      .level_enable(stage_enable[TreeStages:1]),
      .operand     (k1_row),
      .sum_vector  (k1_sum),
      .carry_vector(k1_carry)
  );

  chd_mimo_csa_tree #(
      .Operands    (SampleRows + 1),
      .Width       (FilterSumWidth),
      .RegisterMask(TreeMask)
  ) u_tree_k2 (
      .clk         (clk),
      .level_enable(stage_enable[TreeStages:1]),
      .operand     (k2_row),
      .sum_vector  (k2_sum),
      .carry_vector(k2_carry)
  );

  chd_mimo_csa_tree #(
      .Operands    (SampleRows + 1),
      .Width       (FilterSumWidth),
      .RegisterMask(TreeMask)
  ) u_tree_k3 (
      .clk         (clk),
      .level_enable(stage_enable[TreeStages:1]),
      .operand     (k3_row),
      .sum_vector  (k3_sum),
      .carry_vector(k3_carry)
  );

  // Merge into k1 - k3 and k1 + k2
  always_comb begin
    pair_re_d = add_3_2(k1_sum, k1_carry, ~k3_sum);
    pair_re_d = add_3_2(pair_re_d[0], pair_re_d[1], ~k3_carry);
    pair_im_d = add_3_2(k1_sum, k1_carry, k2_sum);
    pair_im_d = add_3_2(pair_im_d[0], pair_im_d[1], k2_carry);
  end

  always_ff @(posedge clk) begin
    if (stage_enable[MergeStage]) begin
      pair_re_q <= pair_re_d;
      pair_im_q <= pair_im_d;
    end
  end

  // Resolve and drop the fraction
  assign total_re = pair_re_q[0] + pair_re_q[1];
  assign total_im = pair_im_q[0] + pair_im_q[1];

  always_ff @(posedge clk) begin
    if (stage_enable[ResolveStage]) begin
      shifted_re_q <= ShiftedWidth'(total_re >>> FilterRoundBit);
      shifted_im_q <= ShiftedWidth'(total_im >>> FilterRoundBit);
    end
  end

  // Saturate
  always_ff @(posedge clk) begin
    if (stage_enable[SaturateStage]) begin
      symbol_q.re <= round_saturate(shifted_re_q);
      symbol_q.im <= round_saturate(shifted_im_q);
    end
  end

  // Hold the symbol a further stage, which keeps the filter latency of the tap loop
  always_ff @(posedge clk) begin
    if (stage_enable[FilterLatency-1]) begin
      symbol <= symbol_q;
    end
  end

endmodule
