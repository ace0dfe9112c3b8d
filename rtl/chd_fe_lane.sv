// Front-end lane

module chd_fe_lane
  import chd_pkg::*;
  import chd_fe_pkg::*;
#(
    parameter int Samples = 32,
    localparam int SamplesLog2 = $clog2(Samples),
    localparam int DcWidth = 25,
    localparam int DcFracBits = 16,
    localparam logic signed [DcWidth-1:0] DcRoundBias = DcWidth'(1) <<< 13,
    localparam int CoefWidth = FeCoefWidth,
    localparam int History = SkewTaps - 1,
    localparam int SumWidth = AdcWidth + SamplesLog2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic counter_clear,

    // Stage 1 beat and settings
    input logic                                       valid_s1,
    input adc_sample_t [  Samples-1:0]                sample_s1,
    input logic                                       clip_s1,
    input logic                                       dc_enable_s1,
    input logic        [          3:0]                dc_leak_shift_s1,
    input logic        [CoefWidth-1:0]                gain_s1,
    input logic        [ SkewTaps-1:0][CoefWidth-1:0] skew_tap_s1,
    input logic        [          8:2]                valid_stage,

    // Skew filter, stage 9
    output fe_data_t [Samples-1:0] filter_s9,

    // Rail samples of the beat and their running count
    output logic     rail_s1,
    output counter_t clip_total
);

  // Track the DC level
  logic signed [DcWidth-1:0] dc_q;
  logic signed [DcWidth-1:0] dc_rounded_q;
  logic signed [DcWidth-1:0] dc_mean;
  logic signed [DcWidth-1:0] dc_step;
  logic signed [10:0] dc_applied;
  logic sum_valid;
  logic signed [SumWidth-1:0] sample_sum;
  logic [5:0] sum_side;
  logic signed [Samples-1:0][SumWidth-1:0] sum_in;

  for (genvar n = 0; n < Samples; n++) begin : g_sum_in
    assign sum_in[n] = SumWidth'(sample_s1[n]);
  end

  chd_fe_sum_tree #(
      .Count    (Samples),
      .Width    (SumWidth),
      .SideWidth(6)
  ) u_dc_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (valid_s1),
      .in_value (sum_in),
      .in_side  ({clip_s1, dc_enable_s1, dc_leak_shift_s1}),
      .out_valid(sum_valid),
      .out_sum  (sample_sum),
      .out_side (sum_side)
  );

  assign dc_mean = DcWidth'(sample_sum) <<< (DcFracBits - SamplesLog2);
  // Leak with two shifts and one three-input add, to keep a single carry chain
  assign dc_step = (dc_mean >>> sum_side[3:0]) - (dc_q >>> sum_side[3:0]);

  // Update on unclipped beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_q <= '0;
    end else if (clear) begin
      dc_q <= '0;
    end else if (sum_valid) begin
      if (!sum_side[4]) begin
        dc_q <= '0;
      end else if (!sum_side[5]) begin
        dc_q <= dc_q + dc_step;
      end
    end
  end

  // Keep a twin of the estimate biased by half a unit of the subtracted level, so rounding is a
  // bit select. The twin takes the step of the plain estimate because the leak shifts that one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_rounded_q <= DcRoundBias;
    end else if (clear) begin
      dc_rounded_q <= DcRoundBias;
    end else if (sum_valid) begin
      if (!sum_side[4]) begin
        dc_rounded_q <= DcRoundBias;
      end else if (!sum_side[5]) begin
        dc_rounded_q <= dc_rounded_q + dc_step;
      end
    end
  end

  assign dc_applied = dc_rounded_q[DcWidth-1-:11];

  // Subtract DC
  fe_level_t [Samples-1:0] level_s2;
  logic [CoefWidth-1:0] gain_s2;
  logic [SkewTaps-1:0][CoefWidth-1:0] tap_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int n = 0; n < Samples; n++) begin
        level_s2[n] <= (11'(sample_s1[n]) <<< 2) - (dc_enable_s1 ? dc_applied : 11'sd0);
      end
      gain_s2 <= gain_s1;
      tap_s2  <= skew_tap_s1;
    end
  end

  // Multiply gain in two halves
  logic signed [Samples-1:0][15:0] scaled_high_s3;
  logic signed [Samples-1:0][17:0] scaled_low_s3;
  logic [SkewTaps-1:0][CoefWidth-1:0] tap_s3;

  always_ff @(posedge clk) begin
    if (valid_stage[2]) begin
      for (int n = 0; n < Samples; n++) begin
        scaled_high_s3[n] <= $signed(level_s2[n][10:FeLowBits]) * $signed({1'b0, gain_s2});
        scaled_low_s3[n]  <= $signed({1'b0, level_s2[n][FeLowBits-1:0]}) * $signed({1'b0, gain_s2});
      end
      tap_s3 <= tap_s2;
    end
  end

  // Round and clamp gained sample
  fe_data_t [Samples-1:0] gained_s4;
  logic [SkewTaps-1:0][CoefWidth-1:0] tap_s4;

  always_ff @(posedge clk) begin
    if (valid_stage[3]) begin
      for (int n = 0; n < Samples; n++) begin
        gained_s4[n] <= fe_saturate(
            ((32'($signed(
                scaled_high_s3[n]
            )) <<< FeLowBits) + 32'($signed(
                scaled_low_s3[n])) + 32'sd128) >>> 8
        );
      end
      tap_s4 <= tap_s3;
    end
  end

  // Keep previous beat's tail
  fe_data_t [History-1:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (clear) begin
      history_q <= '0;
    end else if (valid_stage[4]) begin
      for (int m = 0; m < History; m++) begin
        history_q[m] <= gained_s4[Samples-History+m];
      end
    end
  end

  // Multiply taps over two stages
  fe_data_t [Samples+History-1:0] window;
  fe_high_t [Samples-1:0][SkewTaps-1:0] high_s5;
  fe_low_t [Samples-1:0][SkewTaps-1:0] low_s5;

  assign window = {gained_s4, history_q};

  always_ff @(posedge clk) begin
    if (valid_stage[4]) begin
      for (int n = 0; n < Samples; n++) begin
        for (int m = 0; m < SkewTaps; m++) begin
          high_s5[n][m] <= $signed(
              window[n+History-m][FeDataWidth-1:FeLowBits]
          ) * $signed(
              tap_s4[m]
          );
          low_s5[n][m] <= $signed({1'b0, window[n+History-m][FeLowBits-1:0]}) * $signed(tap_s4[m]);
        end
      end
    end
  end

  fe_product_t [Samples-1:0][SkewTaps-1:0] product_s6;

  always_ff @(posedge clk) begin
    if (valid_stage[5]) begin
      for (int n = 0; n < Samples; n++) begin
        for (int m = 0; m < SkewTaps; m++) begin
          product_s6[n][m] <= (fe_product_t'(high_s5[n][m]) <<< FeLowBits)
              + fe_product_t'(low_s5[n][m]);
        end
      end
    end
  end

  // Sum products over three levels
  fe_pair_t [Samples-1:0][3:0] pair_s7;
  fe_quad_t [Samples-1:0][1:0] quad_s8;

  always_ff @(posedge clk) begin
    if (valid_stage[6]) begin
      for (int n = 0; n < Samples; n++) begin
        for (int m = 0; m < 4; m++) begin
          pair_s7[n][m] <= fe_pair_t'(product_s6[n][2*m]) + fe_pair_t'(product_s6[n][2*m+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_stage[7]) begin
      for (int n = 0; n < Samples; n++) begin
        for (int m = 0; m < 2; m++) begin
          quad_s8[n][m] <= fe_quad_t'(pair_s7[n][2*m]) + fe_quad_t'(pair_s7[n][2*m+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_stage[8]) begin
      for (int n = 0; n < Samples; n++) begin
        filter_s9[n] <= fe_saturate((32'(quad_s8[n][0]) + 32'(quad_s8[n][1]) + 32'sd128) >>> 8);
      end
    end
  end

  // Count rail samples
  logic [Samples-1:0][SamplesLog2+1:0] rail;

  for (genvar n = 0; n < Samples; n++) begin : g_rail
    assign rail[n] = (sample_s1[n] == -8'sd128 || sample_s1[n] == 8'sd127) ? 1 : 0;
  end

  logic [Samples-1:0] rail_flag;
  // The count is never negative, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SamplesLog2+1:0] rail_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar n = 0; n < Samples; n++) begin : g_rail_flag
    assign rail_flag[n] = rail[n][0];
  end

  assign rail_s1 = |rail_flag;

  logic clip_count_valid;
  logic [SamplesLog2:0] clip_count;

  // Unused tree outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fe_sum_tree #(
      .Count    (Samples),
      .Width    (SamplesLog2 + 2),
      .SideWidth(1)
  ) u_clip_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (valid_s1),
      .in_value (rail),
      .in_side  (1'b0),
      .out_valid(clip_count_valid),
      .out_sum  (rail_sum),
      .out_side ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign clip_count = rail_sum[SamplesLog2:0];

  // Count clipped samples, saturating
  logic [CounterWidth:0] clip_sum;

  assign clip_sum = (CounterWidth + 1)'(clip_total) + (CounterWidth + 1)'(clip_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_total <= '0;
    end else if (clear || counter_clear) begin
      clip_total <= '0;
    end else if (clip_count_valid) begin
      clip_total <= clip_sum[CounterWidth] ? '1 : clip_sum[CounterWidth-1:0];
    end
  end

endmodule
