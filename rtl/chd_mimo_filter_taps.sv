// Taps of one filter

module chd_mimo_filter_taps
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter int CentreResetRe = 0,
    localparam int Log2Symbols = $clog2(SymbolsPerBeat),
    localparam int GradientOperands = 2 * SymbolsPerBeat,
    localparam int GradientStages = csa_stages(GradientOperands, SumLevelsPerStage),
    localparam int GradientWidth = GradientTermWidth + Log2Symbols,
    localparam int TapCopies = (SymbolsPerBeat + TapCopySymbols - 1) / TapCopySymbols
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        clear,
    input  logic [GradientStages-1:0]                                   level_enable,
    input  logic                                                        step_enable,
    input  logic [SymbolsPerBeat-1:0][Taps-1:0][GradientSliceWidth-1:0] term_sum_re,
    input  logic [SymbolsPerBeat-1:0][Taps-1:0][GradientSliceWidth-1:0] term_carry_re,
    input  logic [SymbolsPerBeat-1:0][Taps-1:0][GradientSliceWidth-1:0] term_sum_im,
    input  logic [SymbolsPerBeat-1:0][Taps-1:0][GradientSliceWidth-1:0] term_carry_im,
    input  logic [               3:0]                                   mu,
    input  logic                                                        update,
    input  logic                                                        load,
    input  tap_t [          Taps-1:0]                                   load_value,
    input  logic                                                        move,
    input  logic [  ShiftChoices-1:0]                                   move_select,
    output acc_t [          Taps-1:0]                                   accumulator,
    output tap_t [          Taps-1:0]                                   tap,
    output tap_t [     TapCopies-1:0][Taps-1:0]                         filter_tap,
    output logic [     TapCopies-1:0][Taps-1:0][       TapSumWidth-1:0] filter_sum,
    output logic [     TapCopies-1:0][Taps-1:0][       TapSumWidth-1:0] filter_diff
);

  localparam int P = SymbolsPerBeat;

  for (genvar index = 0; index < Taps; index++) begin : g_tap
    logic [GradientOperands-1:0][GradientWidth-1:0] operand_re;
    logic [GradientOperands-1:0][GradientWidth-1:0] operand_im;
    logic [GradientWidth-1:0] sum_re;
    logic [GradientWidth-1:0] carry_re;
    logic [GradientWidth-1:0] sum_im;
    logic [GradientWidth-1:0] carry_im;
    acc_t [ShiftChoices-1:0] move_choice;
    acc_t move_value;
    tap_t [TapCopies-1:0] copy_tap;
    logic [TapCopies-1:0][TapSumWidth-1:0] copy_sum;
    logic [TapCopies-1:0][TapSumWidth-1:0] copy_diff;

    // Zero-extend the biased carry-save terms. The P biases add up to a multiple of
    // 2^GradientWidth, which vanishes in the tree's width.
    always_comb begin
      for (int symbol = 0; symbol < P; symbol++) begin
        operand_re[2*symbol]   = GradientWidth'(term_sum_re[symbol][index]);
        operand_re[2*symbol+1] = GradientWidth'(term_carry_re[symbol][index]);
        operand_im[2*symbol]   = GradientWidth'(term_sum_im[symbol][index]);
        operand_im[2*symbol+1] = GradientWidth'(term_carry_im[symbol][index]);
      end
    end

    chd_mimo_csa_tree #(
        .Operands      (GradientOperands),
        .Width         (GradientWidth),
        .LevelsPerStage(SumLevelsPerStage)
    ) u_tree_re (
        .clk         (clk),
        .level_enable(level_enable),
        .operand     (operand_re),
        .sum_vector  (sum_re),
        .carry_vector(carry_re)
    );

    chd_mimo_csa_tree #(
        .Operands      (GradientOperands),
        .Width         (GradientWidth),
        .LevelsPerStage(SumLevelsPerStage)
    ) u_tree_im (
        .clk         (clk),
        .level_enable(level_enable),
        .operand     (operand_im),
        .sum_vector  (sum_im),
        .carry_vector(carry_im)
    );

    // Move by whole symbols, two taps each
    for (genvar choice = 0; choice < ShiftChoices; choice++) begin : g_choice
      localparam int Source = index - 2 * (choice - ShiftLimit);

      if (Source >= 0 && Source < Taps) begin : g_source
        assign move_choice[choice] = move_select[choice] ? accumulator[Source] : '0;
      end else begin : g_edge
        assign move_choice[choice] = '0;
      end
    end

    always_comb begin
      move_value = '0;
      for (int choice = 0; choice < ShiftChoices; choice++) begin
        move_value = move_value | move_choice[choice];
      end
    end

    chd_mimo_tap #(
        .GradientWidth(GradientWidth),
        .Log2Symbols  (Log2Symbols),
        .ResetRe      ((index == CentreTap) ? CentreResetRe : 0),
        .Copies       (TapCopies)
    ) u_tap (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .step_enable(step_enable),
        .sum_re     (sum_re),
        .carry_re   (carry_re),
        .sum_im     (sum_im),
        .carry_im   (carry_im),
        .mu         (mu),
        .update     (update),
        .load       (load),
        .load_value (load_value[index]),
        .move       (move),
        .move_value (move_value),
        .accumulator(accumulator[index]),
        .tap        (tap[index]),
        .filter_tap (copy_tap),
        .filter_sum (copy_sum),
        .filter_diff(copy_diff)
    );

    for (genvar copy = 0; copy < TapCopies; copy++) begin : g_copy
      assign filter_tap[copy][index]  = copy_tap[copy];
      assign filter_sum[copy][index]  = copy_sum[copy];
      assign filter_diff[copy][index] = copy_diff[copy];
    end
  end

endmodule
