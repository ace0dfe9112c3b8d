// Beat gradient of one tap

module chd_mimo_gradient_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter  int SymbolsPerBeat = 16,
    localparam int Log2Symbols    = $clog2(SymbolsPerBeat),
    localparam int GradientWidth  = GradientTermWidth + Log2Symbols,
    localparam int Stages         = csa_stages(2 * SymbolsPerBeat, GradientLevelsPerStage)
) (
    input  logic                                         clk,
    input  logic [          Stages:0]                    stage_enable,
    input  logic [SymbolsPerBeat-1:0][   ErrorWidth-1:0] error_re,
    input  logic [SymbolsPerBeat-1:0][   ErrorWidth-1:0] error_im,
    input  logic [SymbolsPerBeat-1:0][ErrorSumWidth-1:0] error_sum,
    input  logic [SymbolsPerBeat-1:0][      XgWidth-1:0] sample_re,
    input  logic [SymbolsPerBeat-1:0][        XgWidth:0] sample_nsum,
    input  logic [SymbolsPerBeat-1:0][        XgWidth:0] sample_diff,
    output logic [ GradientWidth-1:0]                    sum_re,
    output logic [ GradientWidth-1:0]                    carry_re,
    output logic [ GradientWidth-1:0]                    sum_im,
    output logic [ GradientWidth-1:0]                    carry_im
);

  localparam int P = SymbolsPerBeat;
  localparam int SampleRows = P * XgWidth;
  localparam int SumRows = P * (XgWidth + 1);

  // Register after the first three levels, then at even spacing so that the last stage holds the
  // last level and the merge
  function automatic logic [31:0] gradient_tree_mask(int levels, int stages);
    logic [31:0] mask;
    int spacing;
    spacing = (levels - 2 + stages - 1) / stages;
    mask = '0;
    for (int level = 2; level < levels - 1; level += spacing) begin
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
  localparam int TreeLevels = csa_levels(SampleRows);
  localparam logic [31:0] TreeMask = gradient_tree_mask(TreeLevels, Stages);
  localparam int TreeStages = csa_registers_below(TreeMask, TreeLevels);
  localparam int SumLevels = csa_levels(SumRows);
  localparam bit TreesFit = (TreeStages == Stages) && (SumLevels == TreeLevels);

  if (!TreesFit) begin : g_stage_check
    $error("chd_mimo_gradient_slice: the tree stages do not end in the merge stage");
  end

  // Row offsets, alike for both parts because the k2 and k3 multiplies have the same widths
  localparam longint OffsetK1 = longint'(P) * row_offset(ErrorSumWidth, XgWidth);
  localparam longint OffsetK23 = longint'(P) * row_offset(ErrorWidth, XgWidth + 1);
  localparam logic [GradientWidth-1:0] MergeOffset = GradientWidth'(OffsetK1 + OffsetK23);

  logic [SampleRows-1:0][GradientWidth-1:0] k1_row;
  logic [SumRows-1:0][GradientWidth-1:0] k2_row;
  logic [SumRows-1:0][GradientWidth-1:0] k3_row;
  logic [GradientWidth-1:0] k1_sum;
  logic [GradientWidth-1:0] k1_carry;
  logic [GradientWidth-1:0] k2_sum;
  logic [GradientWidth-1:0] k2_carry;
  logic [GradientWidth-1:0] k3_sum;
  logic [GradientWidth-1:0] k3_carry;
  logic [1:0][GradientWidth-1:0] pair_k1;
  logic [1:0][GradientWidth-1:0] pair_re;
  logic [1:0][GradientWidth-1:0] pair_im;
  logic [1:0][GradientWidth-1:0] pair_re_q;
  logic [1:0][GradientWidth-1:0] pair_im_q;

  // Partial product row of a signed multiply. The top bit is inverted, and the whole row for the
  // multiplier's sign bit, so that no row needs sign extension. The merge adds the offsets.
  function automatic logic [GradientWidth-1:0] partial_row(
      logic [ErrorSumWidth-1:0] multiplicand, int width, logic select, logic sign_row, int shift);
    logic [ErrorSumWidth-1:0] used;
    logic [ErrorSumWidth-1:0] top;
    logic [ErrorSumWidth-1:0] row;
    used = ErrorSumWidth'((1 << width) - 1);
    top  = ErrorSumWidth'(1 << (width - 1));
    row  = ((multiplicand & {ErrorSumWidth{select}}) ^ (sign_row ? used ^ top : top)) & used;
    return GradientWidth'(row) << shift;
  endfunction

  function automatic logic [1:0][GradientWidth-1:0] add_3_2(logic [GradientWidth-1:0] first,
                                                            logic [GradientWidth-1:0] second,
                                                            logic [GradientWidth-1:0] third);
    logic [1:0][GradientWidth-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  // Form e times conj(xg) as partial products, rows of equal weight side by side
  always_comb begin
    for (int symbol = 0; symbol < P; symbol++) begin
      for (int bit_index = 0; bit_index < XgWidth; bit_index++) begin
        k1_row[bit_index*P+symbol] = partial_row(
          error_sum[symbol],
          ErrorSumWidth,
          sample_re[symbol][bit_index],
          bit_index == XgWidth - 1,
          bit_index
        );
      end
      for (int bit_index = 0; bit_index <= XgWidth; bit_index++) begin
        k2_row[bit_index*P+symbol] = partial_row(
          ErrorSumWidth'(error_re[symbol]),
          ErrorWidth,
          sample_nsum[symbol][bit_index],
          bit_index == XgWidth,
          bit_index
        );
        k3_row[bit_index*P+symbol] = partial_row(
          ErrorSumWidth'(error_im[symbol]),
          ErrorWidth,
          sample_diff[symbol][bit_index],
          bit_index == XgWidth,
          bit_index
        );
      end
    end
  end

  // Sum each product kind over the symbols
  chd_mimo_csa_tree #(
      .Operands    (SampleRows),
      .Width       (GradientWidth),
      .RegisterMask(TreeMask)
  ) u_tree_k1 (
      .clk         (clk),
      .level_enable(stage_enable[Stages-1:0]),
      .operand     (k1_row),
      .sum_vector  (k1_sum),
      .carry_vector(k1_carry)
  );

  chd_mimo_csa_tree #(
      .Operands    (SumRows),
      .Width       (GradientWidth),
      .RegisterMask(TreeMask)
  ) u_tree_k2 (
      .clk         (clk),
      .level_enable(stage_enable[Stages-1:0]),
      .operand     (k2_row),
      .sum_vector  (k2_sum),
      .carry_vector(k2_carry)
  );

  chd_mimo_csa_tree #(
      .Operands    (SumRows),
      .Width       (GradientWidth),
      .RegisterMask(TreeMask)
  ) u_tree_k3 (
      .clk         (clk),
      .level_enable(stage_enable[Stages-1:0]),
      .operand     (k3_row),
      .sum_vector  (k3_sum),
      .carry_vector(k3_carry)
  );

  // Merge into k1 + k3 and k1 + k2
  always_comb begin
    pair_k1 = add_3_2(k1_sum, k1_carry, MergeOffset);
    pair_re = add_3_2(pair_k1[0], pair_k1[1], k3_sum);
    pair_re = add_3_2(pair_re[0], pair_re[1], k3_carry);
    pair_im = add_3_2(pair_k1[0], pair_k1[1], k2_sum);
    pair_im = add_3_2(pair_im[0], pair_im[1], k2_carry);
  end

  always_ff @(posedge clk) begin
    if (stage_enable[Stages]) begin
      pair_re_q <= pair_re;
      pair_im_q <= pair_im;
    end
  end

  assign sum_re   = pair_re_q[0];
  assign carry_re = pair_re_q[1];
  assign sum_im   = pair_im_q[0];
  assign carry_im = pair_im_q[1];

endmodule
