// Sub-block phase unwrap

module chd_cpr_unwrap #(
    parameter int Blocks = 2,
    parameter int EstimateWidth = 14,
    parameter int PhaseWidth = 16,
    parameter int RotationWidth = 12,
    localparam int Levels = $clog2(Blocks),
    localparam int AdvanceWidth = EstimateWidth + Levels
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              flush,
    input  logic                                              clear,
    input  logic                                              estimate_valid,
    input  logic        [      Blocks-1:0][EstimateWidth-1:0] estimate,
    output logic                                              unwrap_valid,
    output logic                                              restarted,
    output logic        [      Blocks-1:0][   PhaseWidth-1:0] unwrapped,
    output logic        [      Blocks-1:0]                    marginal,
    output logic        [      Blocks-1:0][RotationWidth-1:0] rotation,
    output logic signed [AdvanceWidth-1:0]                    advance
);

  typedef logic signed [EstimateWidth-1:0] estimate_t;
  typedef logic signed [AdvanceWidth-1:0] advance_t;
  typedef logic [PhaseWidth-1:0] phase_t;

  localparam phase_t RoundHalf = phase_t'(1 << (PhaseWidth - RotationWidth - 1));

  // Flag a wrapped difference of 3*pi/16 (33.75 degrees) or more, within pi/16
  // of the quarter-turn ambiguity, as a marginal unwrap decision
  localparam int MarginLimit = 3 << (EstimateWidth - 3);

  // A loop reset restarts the unwrap at the next beat to reach the differences
  logic restart_pending_q;
  logic restart;

  assign restart = estimate_valid && restart_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
    end else if (flush) begin
      restart_pending_q <= 1'b0;
    end else if (clear) begin
      restart_pending_q <= 1'b1;
    end else if (estimate_valid) begin
      restart_pending_q <= 1'b0;
    end
  end

  // Form wrapped differences
  estimate_t last_estimate_q;
  advance_t [Levels:0][Blocks-1:0] prefix_q;
  logic [Levels:0] valid_q;
  logic [Levels:0] restart_q;
  logic [Levels:0][Blocks-1:0] marginal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_estimate_q <= '0;
    end else if (flush) begin
      last_estimate_q <= '0;
    end else if (estimate_valid) begin
      last_estimate_q <= estimate[Blocks-1];
    end
  end

  for (genvar b = 0; b < Blocks; b++) begin : g_difference
    estimate_t previous;
    estimate_t difference;

    if (b == 0) begin : g_first
      assign previous = restart ? '0 : last_estimate_q;
    end else begin : g_next
      assign previous = estimate[b-1];
    end

    // The subtraction wraps at the estimate width, which folds the quarter-turn ambiguity
    assign difference = estimate[b] - previous;

    always_ff @(posedge clk) begin
      prefix_q[0][b] <= advance_t'(difference);
      marginal_q[0][b] <= (b != 0 || !restart)
          && (difference >= estimate_t'(MarginLimit) || difference <= -estimate_t'(MarginLimit));
    end
  end

  // Carry the marginal flags
  always_ff @(posedge clk) begin
    marginal_q[Levels:1] <= marginal_q[Levels-1:0];
  end

  // Sum the prefixes
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int Span = 1 << (level - 1);
    for (genvar b = 0; b < Blocks; b++) begin : g_block
      if (b >= Span) begin : g_add
        always_ff @(posedge clk) begin
          prefix_q[level][b] <= prefix_q[level-1][b] + prefix_q[level-1][b-Span];
        end
      end else begin : g_pass
        always_ff @(posedge clk) begin
          prefix_q[level][b] <= prefix_q[level-1][b];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else if (flush) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else begin
      valid_q   <= {valid_q[Levels-1:0], estimate_valid};
      restart_q <= {restart_q[Levels-1:0], restart};
    end
  end

  // Add the carry from the previous beat, or zero on a restart. A restarted beat
  // reports its advance without the step from the previous beat, which is unknown.
  phase_t carry_q;
  phase_t base;

  assign base = restart_q[Levels] ? '0 : carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
      unwrap_valid <= 1'b0;
      restarted <= 1'b0;
    end else if (flush) begin
      carry_q <= '0;
      unwrap_valid <= 1'b0;
      restarted <= 1'b0;
    end else begin
      unwrap_valid <= valid_q[Levels];
      restarted <= valid_q[Levels] && restart_q[Levels];
      if (valid_q[Levels]) begin
        carry_q <= base + phase_t'(prefix_q[Levels][Blocks-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[Levels]) begin
      for (int b = 0; b < Blocks; b++) begin
        unwrapped[b] <= base + phase_t'(prefix_q[Levels][b]);
        marginal[b] <= marginal_q[Levels][b];
        rotation[b] <= RotationWidth'((base + phase_t'(prefix_q[Levels][b]) + RoundHalf)
            >> (PhaseWidth - RotationWidth));
      end
      advance <= restart_q[Levels] ? prefix_q[Levels][Blocks-1] - prefix_q[Levels][0]
          : prefix_q[Levels][Blocks-1];
    end
  end

endmodule
