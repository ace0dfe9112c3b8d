// Blind phase search fine stage

module chd_cpr_bps_fine
  import chd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  polar_t [31:0] window_polar,
    input  logic   [ 3:0] coarse_index,
    output logic   [13:0] estimate
);

  localparam int FineTests = 8;
  localparam int CoarseStep = 64;
  localparam int FineStep = 8;
  localparam int WindowSymbols = 32;
  localparam int ScoreWidth = 9;
  localparam int WindowWidth = 15;
  localparam int CoarseIndexDelay = 11;
  localparam int SumLevels = 3;
  localparam int SumRadix = 4;

  // Score fine test phases
  logic [FineTests-1:0][WindowWidth-1:0] fine_sum;

  for (genvar test = 0; test < FineTests; test++) begin : g_test
    phase_t test_phase;
    logic [SumLevels:0][WindowSymbols-1:0][WindowWidth-1:0] sum_q;

    assign test_phase = phase_t'(CoarseStep * coarse_index) + phase_t'(FineStep * test - 544);

    for (genvar s = 0; s < WindowSymbols; s++) begin : g_symbol
      logic [ScoreWidth-1:0] score;

      chd_cpr_bps_score u_score (
          .clk       (clk),
          .mag       (window_polar[s].mag),
          .phase     (window_polar[s].phase),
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

  // Pick the fine winner
  logic [2:0] fine_index;

  chd_cpr_argmax #(
      .Count     (FineTests),
      .ValueWidth(WindowWidth)
  ) u_argmax (
      .clk  (clk),
      .value(fine_sum),
      .index(fine_index)
  );

  // Delay coarse winner to the fine one
  logic [3:0] coarse_index_late;

  chd_cpr_delay #(
      .Width(4),
      .Depth(CoarseIndexDelay)
  ) u_index_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (coarse_index),
      .out_data(coarse_index_late)
  );

  // Scale winner to unwrap units
  logic [9:0] best_phase;

  assign best_phase = 10'(CoarseStep * coarse_index_late + FineStep * fine_index - 544);

  always_ff @(posedge clk) begin
    estimate <= {best_phase, 4'b0000};
  end

endmodule
