// Two-stage blind phase search

module chd_cpr_bps
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Blocks = SymbolsPerBeat / 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  polar_t [SymbolsPerBeat-1:0]       in_polar,
    input  logic                              quarter_valid,
    input  polar_t [SymbolsPerBeat-1:0]       held_polar,
    input  polar_t [              11:0]       new_head,
    output logic   [        Blocks-1:0][13:0] estimate
);

  localparam int P = SymbolsPerBeat;
  localparam int Quarters = P / 4;
  localparam int CoarseTests = 16;
  localparam int FineTests = 8;
  localparam int CoarseStep = 64;
  localparam int FineStep = 8;
  localparam int WindowSymbols = 32;
  localparam int Context = 12;
  localparam int Extended = P + 2 * Context;
  localparam int ScoreWidth = 9;
  localparam int QuarterWidth = 12;
  localparam int WindowWidth = 15;
  localparam int InputDelay = 7;
  localparam int ExtendedDelay = 6;
  localparam int CoarseIndexDelay = 11;
  localparam int SumLevels = 3;
  localparam int SumRadix = 4;
  localparam int PolarBits = $bits(polar_t);

  typedef logic signed [QuarterWidth-1:0] quarter_t;
  typedef logic [WindowWidth-1:0] window_t;

  // Align symbols with phasors
  polar_t [P-1:0] scored_polar;

  chd_cpr_delay #(
      .Width(P * PolarBits),
      .Depth(InputDelay)
  ) u_input_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (in_polar),
      .out_data(scored_polar)
  );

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
  logic [Blocks-1:0][3:0] coarse_index;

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

  // Keep symbols around held beat
  polar_t [Context-1:0] tail_q;
  polar_t [Extended-1:0] extended_q;
  polar_t [Extended-1:0] fine_polar;
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      tail_q <= '0;
    end else if (flush) begin
      held_q <= 1'b0;
      tail_q <= '0;
    end else if (quarter_valid) begin
      held_q <= 1'b1;
      tail_q <= held_q ? held_polar[P-1-:Context] : '0;
    end
  end

  always_ff @(posedge clk) begin
    extended_q <= {new_head, held_polar, tail_q};
  end

  chd_cpr_delay #(
      .Width(Extended * PolarBits),
      .Depth(ExtendedDelay)
  ) u_extended_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (extended_q),
      .out_data(fine_polar)
  );

  // Score fine test phases
  logic [Blocks-1:0][3:0] coarse_index_late;

  chd_cpr_delay #(
      .Width(Blocks * 4),
      .Depth(CoarseIndexDelay)
  ) u_index_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (coarse_index),
      .out_data(coarse_index_late)
  );

  for (genvar b = 0; b < Blocks; b++) begin : g_fine
    logic [FineTests-1:0][WindowWidth-1:0] fine_sum;
    logic [2:0] fine_index;
    logic [9:0] best_phase;

    for (genvar test = 0; test < FineTests; test++) begin : g_test
      phase_t test_phase;
      logic [SumLevels:0][WindowSymbols-1:0][WindowWidth-1:0] sum_q;

      assign test_phase = phase_t'(CoarseStep * coarse_index[b]) + phase_t'(FineStep * test - 544);

      for (genvar s = 0; s < WindowSymbols; s++) begin : g_symbol
        logic [ScoreWidth-1:0] score;

        chd_cpr_bps_score u_score (
            .clk       (clk),
            .mag       (fine_polar[8*b+s].mag),
            .phase     (fine_polar[8*b+s].phase),
            .test_phase(test_phase),
            .score     (score)
        );

        assign sum_q[0][s] = WindowWidth'(score);
      end

      // Sum four terms per stage
      for (genvar level = 1; level <= SumLevels; level++) begin : g_level
        localparam int Inputs = WindowSymbols >> (2 * (level - 1));
        localparam int Radix = (Inputs >= SumRadix) ? SumRadix : Inputs;
        for (genvar s = 0; s < Inputs / Radix; s++) begin : g_node
          always_ff @(posedge clk) begin
            if (Radix == SumRadix) begin
              sum_q[level][s] <= sum_q[level-1][4*s] + sum_q[level-1][4*s+1]
                  + sum_q[level-1][4*s+2] + sum_q[level-1][4*s+3];
            end else begin
              sum_q[level][s] <= sum_q[level-1][2*s] + sum_q[level-1][2*s+1];
            end
          end
        end
        for (genvar s = Inputs / Radix; s < WindowSymbols; s++) begin : g_unused
          assign sum_q[level][s] = '0;
        end
      end

      assign fine_sum[test] = sum_q[SumLevels][0];
    end

    chd_cpr_argmax #(
        .Count     (FineTests),
        .ValueWidth(WindowWidth)
    ) u_argmax (
        .clk  (clk),
        .value(fine_sum),
        .index(fine_index)
    );

    // Scale winner to unwrap units
    assign best_phase = 10'(CoarseStep * coarse_index_late[b] + FineStep * fine_index - 544);
    always_ff @(posedge clk) begin
      estimate[b] <= {best_phase, 4'b0000};
    end
  end

endmodule
