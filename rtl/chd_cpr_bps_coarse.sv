// Blind phase search coarse stage

module chd_cpr_bps_coarse
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Blocks = SymbolsPerBeat / 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    input  polar_t [SymbolsPerBeat-1:0]      scored_polar,
    input  logic                             quarter_valid,
    output logic   [        Blocks-1:0][3:0] coarse_index
);

  localparam int P = SymbolsPerBeat;
  localparam int Quarters = P / 4;
  localparam int CoarseTests = 16;
  localparam int CoarseStep = 64;
  localparam int ScoreWidth = 9;
  localparam int QuarterWidth = 12;
  localparam int WindowWidth = 15;

  typedef logic signed [QuarterWidth-1:0] quarter_t;

  // Score coarse test phases
  logic [CoarseTests-1:0][P-1:0][ScoreWidth-1:0] coarse_score;

  for (genvar test = 0; test < CoarseTests; test++) begin : g_coarse_test
    for (genvar n = 0; n < P; n++) begin : g_symbol
      chd_cpr_bps_score u_score (
          .clk       (clk),
          .mag       (scored_polar[n].mag),
          .phase     (scored_polar[n].phase),
          .test_phase(phase_t'(CoarseStep * test - 512)),
          .score     (coarse_score[test][n])
      );
    end
  end

  // Sum coarse score windows
  logic [Blocks-1:0][CoarseTests-1:0][WindowWidth-1:0] coarse_window;

  for (genvar unit = 0; unit < CoarseTests / 2; unit++) begin : g_coarse_window
    quarter_t [2*Quarters-1:0] pair_x_q;
    quarter_t [2*Quarters-1:0] pair_y_q;
    quarter_t [Quarters-1:0] quarter_x_q;
    quarter_t [Quarters-1:0] quarter_y_q;
    logic release_beat;
    logic window_valid;
    logic [Blocks-1:0][WindowWidth-1:0] window_x;
    logic [Blocks-1:0][WindowWidth-1:0] window_y;

    always_ff @(posedge clk) begin
      for (int m = 0; m < 2 * Quarters; m++) begin
        pair_x_q[m] <= quarter_t'(coarse_score[2*unit][2*m]) + quarter_t'(coarse_score[2*unit][2*m+1]);
        pair_y_q[m] <= quarter_t'(coarse_score[2*unit+1][2*m])
            + quarter_t'(coarse_score[2*unit+1][2*m+1]);
      end
      for (int m = 0; m < Quarters; m++) begin
        quarter_x_q[m] <= pair_x_q[2*m] + pair_x_q[2*m+1];
        quarter_y_q[m] <= pair_y_q[2*m] + pair_y_q[2*m+1];
      end
    end

    chd_cpr_window #(
        .SymbolsPerBeat(P),
        .QuarterWidth  (QuarterWidth),
        .WindowWidth   (WindowWidth)
    ) u_window (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .quarter_valid(quarter_valid),
        .quarter_x    (quarter_x_q),
        .quarter_y    (quarter_y_q),
        .release_beat (release_beat),
        .window_valid (window_valid),
        .window_x     (window_x),
        .window_y     (window_y)
    );

    for (genvar b = 0; b < Blocks; b++) begin : g_block
      assign coarse_window[b][2*unit]   = window_x[b];
      assign coarse_window[b][2*unit+1] = window_y[b];
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Drop duplicate strobes
    logic unused_strobe;
    assign unused_strobe = ^{release_beat, window_valid};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Pick coarse winners
  for (genvar b = 0; b < Blocks; b++) begin : g_coarse_argmax
    chd_cpr_argmax #(
        .Count     (CoarseTests),
        .ValueWidth(WindowWidth)
    ) u_argmax (
        .clk  (clk),
        .value(coarse_window[b]),
        .index(coarse_index[b])
    );
  end

endmodule
