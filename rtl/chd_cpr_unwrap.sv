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
  typedef logic [EstimateWidth-1:0] size_t;
  typedef logic signed [EstimateWidth:0] pair_t;
  typedef logic [EstimateWidth:0] pair_size_t;

  localparam phase_t RoundHalf = phase_t'(1 << (PhaseWidth - RotationWidth - 1));

  // Flag on sums of neighbouring differences at 7*pi/64 (19.7 degrees), because the
  // windows that straddle a step near the quarter-turn ambiguity spread it over sub-blocks.
  localparam int PairLimit = 7 << (EstimateWidth - 5);
  localparam int PairWidth = EstimateWidth + 1;

  // Restart after a loop reset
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
  size_t [Blocks-1:0] size_q;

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
    end

    // Take each difference size from the reverse subtraction, formed beside the forward one
    // so that no negation follows it
    estimate_t reverse;

    assign reverse = previous - estimate[b];

    always_ff @(posedge clk) begin
      if (estimate_valid) begin
        size_q[b] <= (b == 0 && restart) ? '0
            : difference[EstimateWidth-1] ? size_t'(reverse) : size_t'(difference);
      end
    end
  end

  // Sum neighbouring differences
  pair_t last_difference_q;
  pair_size_t [Blocks-1:0] pair_size_q;
  logic [Blocks-1:0] earlier_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_difference_q <= '0;
    end else if (flush) begin
      last_difference_q <= '0;
    end else if (valid_q[0]) begin
      last_difference_q <= pair_t'(prefix_q[0][Blocks-1]);
    end
  end

  for (genvar b = 0; b < Blocks; b++) begin : g_pair
    pair_t current;
    pair_t preceding;
    pair_t sum;
    pair_t negated;

    if (b == 0) begin : g_first
      assign current   = restart_q[0] ? '0 : pair_t'(prefix_q[0][0]);
      assign preceding = restart_q[0] ? '0 : last_difference_q;
    end else if (b == 1) begin : g_second
      assign current   = pair_t'(prefix_q[0][1]);
      assign preceding = restart_q[0] ? '0 : pair_t'(prefix_q[0][0]);
    end else begin : g_next
      assign current   = pair_t'(prefix_q[0][b]);
      assign preceding = pair_t'(prefix_q[0][b-1]);
    end

    assign sum = current + preceding;
    assign negated = -current - preceding;

    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        pair_size_q[b] <= pair_size_t'(sum[PairWidth-1] ? negated : sum);
        earlier_q[b]   <= (b != 0) && (size_q[(b+Blocks-1)%Blocks] > size_q[b]);
      end
    end
  end

  // Keep the last pair
  pair_size_t last_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pair_q <= '0;
    end else if (flush) begin
      last_pair_q <= '0;
    end else if (valid_q[1]) begin
      last_pair_q <= pair_size_q[Blocks-1];
    end
  end

  // Find the peaks
  logic [Blocks-1:0] peak;
  logic [Blocks-1:0] flag;

  for (genvar b = 0; b < Blocks; b++) begin : g_peak
    pair_size_t left;
    pair_size_t right;

    if (b == 0) begin : g_first
      assign left = restart_q[1] ? '0 : last_pair_q;
    end else begin : g_left
      assign left = pair_size_q[b-1];
    end

    if (b == Blocks - 1) begin : g_last
      assign right = '0;
    end else begin : g_right
      assign right = pair_size_q[b+1];
    end

    assign peak[b] = (pair_size_q[b] >= pair_size_t'(PairLimit)) && (pair_size_q[b] >= left)
        && (pair_size_q[b] > right);
  end

  // Flag the larger difference
  for (genvar b = 0; b < Blocks; b++) begin : g_flag
    if (b == Blocks - 1) begin : g_last
      assign flag[b] = peak[b] && !earlier_q[b];
    end else begin : g_next
      assign flag[b] = (peak[b] && !earlier_q[b]) || (peak[b+1] && earlier_q[b+1]);
    end
  end

  // Carry the marginal flags
  logic [Blocks-1:0] marginal_flag;

  if (Levels == 1) begin : g_direct
    assign marginal_flag = flag;
  end else begin : g_carry
    logic [Levels:2][Blocks-1:0] marginal_q;

    always_ff @(posedge clk) begin
      marginal_q[2] <= flag;
    end

    for (genvar level = 3; level <= Levels; level++) begin : g_level
      always_ff @(posedge clk) begin
        marginal_q[level] <= marginal_q[level-1];
      end
    end

    assign marginal_flag = marginal_q[Levels];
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

  // Add the beat carry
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
        marginal[b] <= marginal_flag[b];
        rotation[b] <= RotationWidth'((base + phase_t'(prefix_q[Levels][b]) + RoundHalf)
            >> (PhaseWidth - RotationWidth));
      end
      advance <= restart_q[Levels] ? prefix_q[Levels][Blocks-1] - prefix_q[Levels][0]
          : prefix_q[Levels][Blocks-1];
    end
  end

endmodule
