// Gradient and tap update of one filter

module chd_mimo_filter_update
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter int CentreResetRe = 0,
    localparam int ExtSamples = 2 * SymbolsPerBeat + HistorySamples,
    localparam int GradientStages = csa_stages(2 * SymbolsPerBeat, SumLevelsPerStage),
    localparam int TapCopies = (SymbolsPerBeat + TapCopySymbols - 1) / TapCopySymbols
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          clear,
    input  logic                                                          term_enable,
    input  logic [GradientStages-1:0]                                     level_enable,
    input  logic                                                          step_enable,
    input  logic [SymbolsPerBeat-1:0][   ErrorWidth-1:0]                  error_re,
    input  logic [SymbolsPerBeat-1:0][   ErrorWidth-1:0]                  error_im,
    input  logic [SymbolsPerBeat-1:0][ErrorSumWidth-1:0]                  error_sum,
    input  logic [    ExtSamples-1:0][      XgWidth-1:0]                  sample_re,
    input  logic [    ExtSamples-1:0][        XgWidth:0]                  sample_nsum,
    input  logic [    ExtSamples-1:0][        XgWidth:0]                  sample_diff,
    input  logic [               3:0]                                     mu,
    input  logic                                                          update,
    input  logic                                                          load,
    input  tap_t [          Taps-1:0]                                     load_value,
    input  logic                                                          move,
    input  logic [  ShiftChoices-1:0]                                     move_select,
    output acc_t [          Taps-1:0]                                     accumulator,
    output tap_t [          Taps-1:0]                                     tap,
    output tap_t [     TapCopies-1:0][         Taps-1:0]                  filter_tap,
    output logic [     TapCopies-1:0][         Taps-1:0][TapSumWidth-1:0] filter_sum,
    output logic [     TapCopies-1:0][         Taps-1:0][TapSumWidth-1:0] filter_diff
);

  localparam int P = SymbolsPerBeat;

  // Gradient slices
  logic [P-1:0][Taps-1:0][GradientSliceWidth-1:0] term_sum_re;
  logic [P-1:0][Taps-1:0][GradientSliceWidth-1:0] term_carry_re;
  logic [P-1:0][Taps-1:0][GradientSliceWidth-1:0] term_sum_im;
  logic [P-1:0][Taps-1:0][GradientSliceWidth-1:0] term_carry_im;

  for (genvar symbol = 0; symbol < P; symbol++) begin : g_gradient
    logic [Taps-1:0][XgWidth-1:0] window_re;
    logic [Taps-1:0][  XgWidth:0] window_nsum;
    logic [Taps-1:0][  XgWidth:0] window_diff;

    // Cut the symbol's window
    always_comb begin
      for (int index = 0; index < Taps; index++) begin
        window_re[index]   = sample_re[2*symbol+index];
        window_nsum[index] = sample_nsum[2*symbol+index];
        window_diff[index] = sample_diff[2*symbol+index];
      end
    end

    chd_mimo_gradient_slice u_gradient (
        .clk        (clk),
        .enable     (term_enable),
        .error_re   (error_re[symbol]),
        .error_im   (error_im[symbol]),
        .error_sum  (error_sum[symbol]),
        .sample_re  (window_re),
        .sample_nsum(window_nsum),
        .sample_diff(window_diff),
        .sum_re     (term_sum_re[symbol]),
        .carry_re   (term_carry_re[symbol]),
        .sum_im     (term_sum_im[symbol]),
        .carry_im   (term_carry_im[symbol])
    );
  end

  // Beat gradient trees and taps
  chd_mimo_filter_taps #(
      .SymbolsPerBeat(P),
      .CentreResetRe (CentreResetRe)
  ) u_taps (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .level_enable (level_enable),
      .step_enable  (step_enable),
      .term_sum_re  (term_sum_re),
      .term_carry_re(term_carry_re),
      .term_sum_im  (term_sum_im),
      .term_carry_im(term_carry_im),
      .mu           (mu),
      .update       (update),
      .load         (load),
      .load_value   (load_value),
      .move         (move),
      .move_select  (move_select),
      .accumulator  (accumulator),
      .tap          (tap),
      .filter_tap   (filter_tap),
      .filter_sum   (filter_sum),
      .filter_diff  (filter_diff)
  );

endmodule
