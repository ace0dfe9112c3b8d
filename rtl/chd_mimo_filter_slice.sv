// Butterfly output for one symbol

module chd_mimo_filter_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                                                  clk,
    input  logic    [FilterLatency-1:WindowStage+1]                               stage_enable,
    input  sample_t [                     Pols-1:0][Taps-1:0]                     window,
    input  logic    [                     Pols-1:0][Taps-1:0][SampleSumWidth-1:0] window_sum,
    input  tap_t    [                     Pols-1:0][Taps-1:0]                     tap,
    input  logic    [                     Pols-1:0][Taps-1:0][   TapSumWidth-1:0] tap_sum,
    input  logic    [                     Pols-1:0][Taps-1:0][   TapSumWidth-1:0] tap_diff,
    output symbol_t                                                               symbol
);

  localparam int Products = Pols * Taps;
  localparam int SumDigits = booth_digits(SampleSumWidth);
  localparam int SampleDigits = booth_digits(SampleWidth);
  localparam int TermOperands = SumDigits + SampleDigits + 1;
  localparam int Operands = Products * TermOperands + 1;
  localparam int StageOperands = csa_count(Operands, FilterFirstLevels);
  localparam int SymbolMax = (1 << (EqWidth - 1)) - 1;
  localparam int ShiftedWidth = FilterSumWidth - FilterRoundBit;

  // Cancel the Booth row offsets and add the rounding half in one constant per tree
  localparam longint TermOffset = booth_offset(
      SampleSumWidth, TapWidth
  ) + booth_offset(
      SampleWidth, TapSumWidth
  );
  localparam logic [FilterSumWidth-1:0] Round = FilterSumWidth'(
      (longint'(1) << (FilterRoundBit - 1)) - longint'(Products) * TermOffset);

  // The second stage must finish the tree
  if (csa_levels(
          StageOperands
      ) + FilterFirstLevels != csa_levels(
          Operands
      ) || StageOperands <= 2 || FilterLatency != WindowStage + 4) begin : g_stages
    $error("chd_mimo_filter_slice: %0d operands do not split into two stages", Operands);
  end

  logic [1:0][Operands-1:0][FilterSumWidth-1:0] operand;
  logic [1:0][StageOperands-1:0][FilterSumWidth-1:0] stage_q;
  logic [1:0][FilterSumWidth-1:0] sum_vector;
  logic [1:0][FilterSumWidth-1:0] carry_vector;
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

  // Partial products of k1 = c(a + b), k2 = a(d - c) and k3 = b(c + d), real part k1 - k3 with
  // k3's digits negated, imaginary part k1 + k2
  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    for (genvar index = 0; index < Taps; index++) begin : g_tap
      localparam int Base = (pol * Taps + index) * TermOperands;

      logic [BoothMaxDigits:0][WordWidth-1:0] k1_row;
      logic [BoothMaxDigits:0][WordWidth-1:0] k2_row;
      logic [BoothMaxDigits:0][WordWidth-1:0] k3_row;

      assign k1_row = booth_rows(
          WordWidth'($signed(
              window_sum[pol][index]
          )),
          SampleSumWidth,
          WordWidth'(tap[pol][index].re),
          TapWidth,
          1'b0
      );
      assign k2_row = booth_rows(
          WordWidth'(window[pol][index].re),
          SampleWidth,
          WordWidth'($signed(
              tap_diff[pol][index]
          )),
          TapSumWidth,
          1'b0
      );
      assign k3_row = booth_rows(
          WordWidth'(window[pol][index].im),
          SampleWidth,
          WordWidth'($signed(
              tap_sum[pol][index]
          )),
          TapSumWidth,
          1'b1
      );

      for (genvar digit = 0; digit < SumDigits; digit++) begin : g_k1
        assign operand[0][Base+digit] = FilterSumWidth'(k1_row[digit]);
        assign operand[1][Base+digit] = FilterSumWidth'(k1_row[digit]);
      end

      for (genvar digit = 0; digit < SampleDigits; digit++) begin : g_k23
        assign operand[0][Base+SumDigits+digit] = FilterSumWidth'(k3_row[digit]);
        assign operand[1][Base+SumDigits+digit] = FilterSumWidth'(k2_row[digit]);
      end

      assign operand[0][Base+TermOperands-1] = FilterSumWidth'(
          k1_row[BoothMaxDigits] + k3_row[BoothMaxDigits]);
      assign operand[1][Base+TermOperands-1] = FilterSumWidth'(
          k1_row[BoothMaxDigits] + k2_row[BoothMaxDigits]);
    end
  end

  assign operand[0][Operands-1] = Round;
  assign operand[1][Operands-1] = Round;

  // First compressor levels in the partial product stage. They stay in this module so that
  // the kept synthesis times the whole stage.
  for (genvar part = 0; part < 2; part++) begin : g_part
    always_ff @(posedge clk) begin
      if (stage_enable[WindowStage+1]) begin
        stage_q[part] <= csa#(Operands, FilterSumWidth, FilterFirstLevels)::compress(operand[part]);
      end
    end

    // Rest of the tree
    chd_mimo_csa_tree #(
        .Operands      (StageOperands),
        .Width         (FilterSumWidth),
        .LevelsPerStage(csa_levels(StageOperands))
    ) u_tree (
        .clk         (clk),
        .level_enable(stage_enable[WindowStage+2]),
        .operand     (stage_q[part]),
        .sum_vector  (sum_vector[part]),
        .carry_vector(carry_vector[part])
    );
  end

  // Resolve, round and saturate
  assign total_re = sum_vector[0] + carry_vector[0];
  assign total_im = sum_vector[1] + carry_vector[1];

  always_ff @(posedge clk) begin
    if (stage_enable[FilterLatency-1]) begin
      symbol.re <= round_saturate(ShiftedWidth'(total_re >>> FilterRoundBit));
      symbol.im <= round_saturate(ShiftedWidth'(total_im >>> FilterRoundBit));
    end
  end

endmodule
