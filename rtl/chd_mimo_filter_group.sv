// Butterfly outputs for a group of symbols

module chd_mimo_filter_group
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input logic clk,
    input logic [FilterLatency-1:WindowStage+1] stage_enable,
    input sample_t [GroupWindowCopies-1:0][Pols-1:0][WindowCopySamples-1:0] window_copy,
    input logic [GroupWindowCopies-1:0][Pols-1:0][WindowCopySamples-1:0][SampleSumWidth-1:0] window_copy_sum,
    input tap_t [GroupTapCopies-1:0][Pols-1:0][Taps-1:0] filter_tap,
    input logic [GroupTapCopies-1:0][Pols-1:0][Taps-1:0][TapSumWidth-1:0] filter_sum,
    input logic [GroupTapCopies-1:0][Pols-1:0][Taps-1:0][TapSumWidth-1:0] filter_diff,
    output symbol_t [FilterGroupSymbols-1:0] symbol
);

  if (FilterGroupSymbols % WindowCopySymbols != 0 || FilterGroupSymbols % TapCopySymbols != 0)
  begin : g_copies
    $error(
        "chd_mimo_filter_group: %0d symbols do not split into window and tap copies",
        FilterGroupSymbols
    );
  end

  for (genvar position = 0; position < FilterGroupSymbols; position++) begin : g_symbol
    localparam int Copy = position / WindowCopySymbols;
    localparam int Offset = 2 * (position % WindowCopySymbols);
    localparam int TapCopy = position / TapCopySymbols;

    sample_t [Pols-1:0][Taps-1:0] window;
    logic [Pols-1:0][Taps-1:0][SampleSumWidth-1:0] window_sum;

    // Cut the symbol's window from its copy
    always_comb begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index < Taps; index++) begin
          window[pol][index] = window_copy[Copy][pol][Offset+index];
          window_sum[pol][index] = window_copy_sum[Copy][pol][Offset+index];
        end
      end
    end

    chd_mimo_filter_slice u_filter (
        .clk         (clk),
        .stage_enable(stage_enable),
        .window      (window),
        .window_sum  (window_sum),
        .tap         (filter_tap[TapCopy]),
        .tap_sum     (filter_sum[TapCopy]),
        .tap_diff    (filter_diff[TapCopy]),
        .symbol      (symbol[position])
    );
  end

endmodule
