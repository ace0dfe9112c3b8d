// Gram-Schmidt orthogonalizer of one polarization

module chd_fe_gsop
  import chd_pkg::*;
  import chd_fe_pkg::*;
#(
    parameter int Samples = 32,
    localparam int SamplesLog2 = $clog2(Samples),
    localparam int StateWidth = 22,
    localparam int StatWidth = 20 + SamplesLog2,
    localparam int StepWidth = StatWidth + 16,
    localparam int ShortWidth = 17
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Skew filter, stage 9
    input logic                   valid_s8,
    input logic                   enable_s8,
    input logic                   valid_s9,
    input logic                   valid_s10,
    input logic                   valid_s11,
    input fe_data_t [Samples-1:0] in_i_s9,
    input fe_data_t [Samples-1:0] in_q_s9,
    input logic                   clip_s11,

    // Output at stage 12
    output sample_t [Samples-1:0] out_s12
);

  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [23:0] mul_t;
  typedef logic signed [17:0] high_t;
  typedef logic signed [18:0] low_t;
  typedef logic signed [SampleWidth-1:0] out_t;
  typedef logic signed [StatWidth-1:0] stat_t;
  typedef logic signed [StepWidth-1:0] step_t;
  typedef logic signed [ShortWidth-1:0] short_t;
  typedef logic signed [StateWidth:0] sum_t;

  localparam state_t StateOne = state_t'(1) <<< 20;
  localparam state_t StateQuarter = state_t'(1) <<< 18;
  localparam state_t StateMax = (state_t'(1) <<< (StateWidth - 1)) - 1;
  localparam state_t StateMin = -StateMax - 1;
  localparam short_t ShortMax = (short_t'(1) <<< (ShortWidth - 1)) - 1;
  localparam short_t ShortMin = -ShortMax - 1;
  localparam stat_t PowerFloor = stat_t'(4 * Samples);

  state_t a_q;
  state_t b_q;
  logic signed [11:0] a_coef;
  logic signed [11:0] b_coef;
  logic enable_s9;

  // Register coefficients a stage ahead
  always_ff @(posedge clk) begin
    if (valid_s8) begin
      a_coef <= enable_s8 ? 12'(a_q >>> 10) : 12'sd1024;
      b_coef <= enable_s8 ? 12'(b_q >>> 10) : 12'sd0;
      enable_s9 <= enable_s8;
    end
  end

  // Multiply coefficients over two stages
  high_t [Samples-1:0] aq_high_s10;
  low_t [Samples-1:0] aq_low_s10;
  high_t [Samples-1:0] bi_high_s10;
  low_t [Samples-1:0] bi_low_s10;
  fe_data_t [Samples-1:0] i_s10;
  logic enable_s10;

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      for (int n = 0; n < Samples; n++) begin
        aq_high_s10[n] <= $signed(in_q_s9[n][FeDataWidth-1:FeLowBits]) * a_coef;
        aq_low_s10[n]  <= $signed({1'b0, in_q_s9[n][FeLowBits-1:0]}) * a_coef;
        bi_high_s10[n] <= $signed(in_i_s9[n][FeDataWidth-1:FeLowBits]) * b_coef;
        bi_low_s10[n]  <= $signed({1'b0, in_i_s9[n][FeLowBits-1:0]}) * b_coef;
        i_s10[n]       <= in_i_s9[n];
      end
      enable_s10 <= enable_s9;
    end
  end

  mul_t [Samples-1:0] aq_s11;
  mul_t [Samples-1:0] bi_s11;
  fe_data_t [Samples-1:0] i_s11;
  logic enable_s11;

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      for (int n = 0; n < Samples; n++) begin
        aq_s11[n] <= (mul_t'(aq_high_s10[n]) <<< FeLowBits) + mul_t'(aq_low_s10[n]);
        bi_s11[n] <= (mul_t'(bi_high_s10[n]) <<< FeLowBits) + mul_t'(bi_low_s10[n]);
        i_s11[n]  <= i_s10[n];
      end
      enable_s11 <= enable_s10;
    end
  end

  // Round and clamp output
  function automatic out_t clamp_out(input logic signed [31:0] value);
    if (value > 32'sd511) begin
      return 10'sd511;
    end else if (value < -32'sd512) begin
      return -10'sd512;
    end
    return SampleWidth'(value);
  endfunction

  logic valid_s12;
  logic clip_s12;
  logic enable_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s12 <= 1'b0;
    end else if (clear) begin
      valid_s12 <= 1'b0;
    end else begin
      valid_s12 <= valid_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s11) begin
      for (int n = 0; n < Samples; n++) begin
        out_s12[n].re <= clamp_out((32'(i_s11[n]) + 32'sd1) >>> 1);
        out_s12[n].im <= clamp_out((32'(aq_s11[n]) + 32'(bi_s11[n]) + 32'sd1024) >>> 11);
      end
      clip_s12   <= clip_s11;
      enable_s12 <= enable_s11;
    end
  end

  // Sum the beat statistics on the top eight bits, to keep the products short
  stat_t [Samples-1:0] ii_s13;
  stat_t [Samples-1:0] iq_s13;
  stat_t [Samples-1:0] qq_s13;

  always_ff @(posedge clk) begin
    if (valid_s12) begin
      for (int n = 0; n < Samples; n++) begin
        ii_s13[n] <= stat_t'($signed(out_s12[n].re[9:2])) * stat_t'($signed(out_s12[n].re[9:2]));
        iq_s13[n] <= stat_t'($signed(out_s12[n].re[9:2])) * stat_t'($signed(out_s12[n].im[9:2]));
        qq_s13[n] <= stat_t'($signed(out_s12[n].im[9:2])) * stat_t'($signed(out_s12[n].im[9:2]));
      end
    end
  end

  logic valid_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s13 <= 1'b0;
    end else if (clear) begin
      valid_s13 <= 1'b0;
    end else begin
      valid_s13 <= valid_s12;
    end
  end

  logic [1:0] side_s13;

  always_ff @(posedge clk) begin
    if (valid_s12) begin
      side_s13 <= {clip_s12, enable_s12};
    end
  end

  logic sum_valid;
  stat_t power_i;
  stat_t cross_sum;
  stat_t power_q;
  logic [1:0] sum_side;

  chd_fe_sum_tree #(
      .Count    (Samples),
      .Width    (StatWidth),
      .SideWidth(2)
  ) u_power_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (valid_s13),
      .in_value (ii_s13),
      .in_side  (side_s13),
      .out_valid(sum_valid),
      .out_sum  (power_i),
      .out_side (sum_side)
  );

  // Unused tree outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fe_sum_tree #(
      .Count    (Samples),
      .Width    (StatWidth),
      .SideWidth(1)
  ) u_cross (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (valid_s13),
      .in_value (iq_s13),
      .in_side  (1'b0),
      .out_valid(),
      .out_sum  (cross_sum),
      .out_side ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Unused tree outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fe_sum_tree #(
      .Count    (Samples),
      .Width    (StatWidth),
      .SideWidth(1)
  ) u_power_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (valid_s13),
      .in_value (qq_s13),
      .in_side  (1'b0),
      .out_valid(),
      .out_sum  (power_q),
      .out_side ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hold the beat sums
  logic norm_valid;
  logic [1:0] norm_side;
  logic norm_strong;
  stat_t norm_power;
  stat_t norm_cross;
  stat_t norm_difference;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else if (clear) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      norm_side       <= sum_side;
      norm_strong     <= power_i >= PowerFloor;
      norm_power      <= power_i;
      norm_cross      <= cross_sum;
      norm_difference <= power_i - power_q;
    end
  end

  // Normalize by earlier beat's exponent
  stat_t average_q;
  logic primed_q;
  stat_t reference;
  logic [4:0] exponent;

  assign reference = primed_q ? average_q : norm_power;

  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < StatWidth; bit_index++) begin
      if (reference[bit_index]) begin
        exponent = 5'(bit_index);
      end
    end
  end

  step_t shifted_b;
  step_t shifted_a;

  // Limit each step
  function automatic short_t limit_step(input step_t value);
    if (value > step_t'(ShortMax)) begin
      return ShortMax;
    end else if (value < step_t'(ShortMin)) begin
      return ShortMin;
    end
    return short_t'(value);
  endfunction

  assign shifted_b = (step_t'(norm_cross) <<< 14) >>> exponent;
  assign shifted_a = (step_t'(norm_difference) <<< 13) >>> exponent;

  logic step_valid;
  logic [1:0] step_side;
  logic step_strong;
  stat_t step_power;
  short_t step_b;
  short_t step_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else if (clear) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      step_side   <= norm_side;
      step_strong <= norm_strong;
      step_power  <= norm_power;
      step_b      <= limit_step(shifted_b);
      step_a      <= limit_step(shifted_a);
    end
  end

  // Hold last update's I power
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_q <= '0;
      primed_q  <= 1'b0;
    end else if (clear) begin
      average_q <= '0;
      primed_q  <= 1'b0;
    end else if (step_valid) begin
      if (!step_side[0]) begin
        average_q <= '0;
        primed_q  <= 1'b0;
      end else if (!step_side[1] && step_strong) begin
        average_q <= step_power;
        primed_q  <= 1'b1;
      end
    end
  end

  // Update coefficients per beat
  function automatic state_t clamp_state(input sum_t value, input state_t low);
    if (value > sum_t'(StateMax)) begin
      return StateMax;
    end else if (value < sum_t'(low)) begin
      return low;
    end
    return StateWidth'(value);
  endfunction

  state_t next_a;
  state_t next_b;

  // Keep a positive, because its negative equilibrium is unstable
  assign next_a = clamp_state(sum_t'(a_q) + sum_t'(step_a), StateQuarter);
  assign next_b = clamp_state(sum_t'(b_q) - sum_t'(step_b), StateMin);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_q <= StateOne;
      b_q <= '0;
    end else if (clear) begin
      a_q <= StateOne;
      b_q <= '0;
    end else if (step_valid) begin
      if (!step_side[0]) begin
        a_q <= StateOne;
        b_q <= '0;
      end else if (!step_side[1] && step_strong) begin
        a_q <= next_a;
        b_q <= next_b;
      end
    end
  end

endmodule
