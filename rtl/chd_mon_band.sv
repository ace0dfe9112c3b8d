// Out-of-band noise and input power

module chd_mon_band
  import chd_pkg::*;
  import chd_mon_band_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int TotalWidth = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      ctl_dp_reset,
    input  logic                                      adc_mon_valid,
    input  adc_sample_t [     Lanes-1:0][Samples-1:0] adc_mon_sample,
    output logic                                      total_valid,
    output logic        [TotalWidth-1:0]              power_total,
    output logic        [TotalWidth-1:0]              noise_total
);

  localparam int Spacing = 16;
  localparam int PowerSpacing = 4;
  localparam int Outputs = Samples / Spacing;
  localparam int PowerSamples = Samples / PowerSpacing;
  localparam int History = BandTaps - Spacing;
  localparam int Pairs = BandTaps / 2;
  localparam int Products = Pairs + 1;
  localparam int PairWidth = AdcWidth + 1;
  localparam int ProductWidth = PairWidth + 10;
  localparam int FilterWidth = ProductWidth + $clog2(Products);
  localparam int OutputShift = 6;
  localparam int MagnitudeWidth = 12;
  localparam int NoiseSquareWidth = 23;
  localparam int NoiseLowWidth = 12;
  localparam int NoiseHighWidth = NoiseSquareWidth - NoiseLowWidth;
  localparam int NoiseTerms = Lanes * Outputs;
  localparam int NoiseLevels = $clog2(NoiseTerms);
  localparam int NoiseBeatWidth = NoiseSquareWidth + NoiseLevels;
  localparam int PowerSquareWidth = 2 * AdcWidth - 1;
  localparam int PowerTerms = Lanes * PowerSamples;
  localparam int PowerBeatWidth = PowerSquareWidth + $clog2(PowerTerms);
  localparam int OutputsLog2 = 14;
  localparam int BeatsLog2 = OutputsLog2 - $clog2(NoiseTerms);
  localparam int FilterDelay = 2 + $clog2(Products);
  localparam int NoiseDelay = FilterDelay + 2 + NoiseLevels;
  localparam int PowerDelay = 2 + $clog2(PowerTerms);
  localparam int AlignDelay = NoiseDelay - PowerDelay;

  // Scale the noise total to one power sample. The squares of the taps sum to
  // 2^BandEnergyLog2, and each output stands for Spacing / PowerSpacing power samples.
  localparam int NoiseShift = BandEnergyLog2 - 2 * OutputShift - $clog2(Spacing / PowerSpacing);

  typedef logic signed [ProductWidth-1:0] product_t;

  // Keep the previous tail
  adc_sample_t [Lanes-1:0][History-1:0] history_q;
  adc_sample_t [Lanes-1:0][History+Samples-1:0] extended;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      extended[lane] = {adc_mon_sample[lane], history_q[lane]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (ctl_dp_reset) begin
      history_q <= '0;
    end else if (adc_mon_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        history_q[lane] <= adc_mon_sample[lane][Samples-1-:History];
      end
    end
  end

  // Count window beats
  logic [BeatsLog2-1:0] beat_count_q;
  logic last_beat;

  assign last_beat = beat_count_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (ctl_dp_reset) begin
      beat_count_q <= '0;
    end else if (adc_mon_valid) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  // Add tap pairs, pick power samples
  logic signed [Lanes-1:0][Outputs-1:0][Products-1:0][PairWidth-1:0] pair_q;
  adc_sample_t [Lanes-1:0][PowerSamples-1:0] power_sample_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int output_index = 0; output_index < Outputs; output_index++) begin
        for (int tap = 0; tap < Pairs; tap++) begin
          pair_q[lane][output_index][tap] <=
              PairWidth'(extended[lane][Spacing*output_index+tap])
              + PairWidth'(extended[lane][Spacing*output_index+BandTaps-1-tap]);
        end
        pair_q[lane][output_index][Pairs] <= PairWidth'(extended[lane][Spacing*output_index+Pairs]);
      end
      // Take the two sample phases of a symbol in turn, because at low dispersion the power
      // at the symbol instants differs from the power between them.
      for (int index = 0; index < PowerSamples; index++) begin
        power_sample_q[lane][index] <= adc_mon_sample[lane][PowerSpacing*index+index%2];
      end
    end
  end

  // Multiply filter pairs
  product_t [Lanes-1:0][Outputs-1:0][Products-1:0] product_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int output_index = 0; output_index < Outputs; output_index++) begin
        for (int tap = 0; tap < Products; tap++) begin
          product_q[lane][output_index][tap] <=
              ProductWidth'(signed'(pair_q[lane][output_index][tap]))
              * ProductWidth'(BandTap[tap]);
        end
      end
    end
  end

  // Square power samples
  logic [PowerTerms-1:0][PowerSquareWidth-1:0] power_square;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < PowerSamples; index++) begin
        logic signed [AdcWidth:0] wide;
        logic [2*AdcWidth-1:0] magnitude;
        wide = (AdcWidth + 1)'(power_sample_q[lane][index]);
        magnitude = (2 * AdcWidth)'(AdcWidth'(wide < 0 ? -wide : wide));
        power_square[lane*PowerSamples+index] = PowerSquareWidth'(magnitude * magnitude);
      end
    end
  end

  // Sum filter products
  logic signed [NoiseTerms-1:0][FilterWidth-1:0] filter_sum;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar output_index = 0; output_index < Outputs; output_index++) begin : g_output
      chd_sum_tree #(
          .Count         (Products),
          .InWidth       (ProductWidth),
          .SignedOperands(1'b1)
      ) u_filter_tree (
          .clk    (clk),
          .operand(product_q[lane][output_index]),
          .sum    (filter_sum[lane*Outputs+output_index])
      );
    end
  end

  // Square filter outputs. A full-scale input gives at most 2,740 after the shift, so 12 bits
  // hold the magnitude and 23 bits its square.
  logic [NoiseTerms-1:0][NoiseSquareWidth-1:0] noise_square;
  logic [NoiseTerms-1:0][NoiseLowWidth-1:0] noise_low;
  logic [NoiseTerms-1:0][NoiseHighWidth-1:0] noise_high;

  always_comb begin
    for (int term = 0; term < NoiseTerms; term++) begin
      logic signed [FilterWidth-1:0] shifted;
      logic [2*MagnitudeWidth-1:0] magnitude;
      shifted = signed'(filter_sum[term]) >>> OutputShift;
      magnitude = (2 * MagnitudeWidth)'(MagnitudeWidth'(shifted < 0 ? -shifted : shifted));
      noise_square[term] = NoiseSquareWidth'(magnitude * magnitude);
      noise_low[term] = noise_square[term][NoiseLowWidth-1:0];
      noise_high[term] = noise_square[term][NoiseSquareWidth-1:NoiseLowWidth];
    end
  end

  // Sum the beat. The trees register the squares at their inputs, so that no border of the
  // kept hierarchy lies in front of an adder. The noise squares are summed in a low and a
  // high half because a single tree at P = 128 needs adds of 26 to 29 bits, whose ripple
  // form synthesis picks and then misses the clock with.
  logic signed [NoiseLowWidth+NoiseLevels-1:0] noise_low_beat;
  logic signed [NoiseHighWidth+NoiseLevels-1:0] noise_high_beat;
  logic signed [PowerBeatWidth-1:0] power_beat;
  logic [PowerBeatWidth-1:0] power_beat_q[AlignDelay];

  chd_sum_tree #(
      .Count           (NoiseTerms),
      .InWidth         (NoiseLowWidth),
      .SignedOperands  (1'b0),
      .RegisterOperands(1'b1)
  ) u_noise_low_tree (
      .clk    (clk),
      .operand(noise_low),
      .sum    (noise_low_beat)
  );

  chd_sum_tree #(
      .Count           (NoiseTerms),
      .InWidth         (NoiseHighWidth),
      .SignedOperands  (1'b0),
      .RegisterOperands(1'b1)
  ) u_noise_high_tree (
      .clk    (clk),
      .operand(noise_high),
      .sum    (noise_high_beat)
  );

  chd_sum_tree #(
      .Count           (PowerTerms),
      .InWidth         (PowerSquareWidth),
      .SignedOperands  (1'b0),
      .RegisterOperands(1'b1)
  ) u_power_tree (
      .clk    (clk),
      .operand(power_square),
      .sum    (power_beat)
  );

  // Join the noise halves
  logic [NoiseBeatWidth-1:0] noise_beat_q;

  always_ff @(posedge clk) begin
    noise_beat_q[NoiseLowWidth-1:0] <= unsigned'(noise_low_beat[NoiseLowWidth-1:0]);
    noise_beat_q[NoiseBeatWidth-1:NoiseLowWidth] <=
        unsigned'(noise_high_beat)
        + (NoiseHighWidth + NoiseLevels)'(noise_low_beat[NoiseLowWidth+:NoiseLevels]);
  end

  // Align the power sum
  always_ff @(posedge clk) begin
    power_beat_q[0] <= unsigned'(power_beat);
    for (int stage = 1; stage < AlignDelay; stage++) begin
      power_beat_q[stage] <= power_beat_q[stage-1];
    end
  end

  // Delay beat flags
  logic [NoiseDelay-1:0] valid_q;
  logic [NoiseDelay-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (ctl_dp_reset) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[NoiseDelay-2:0], adc_mon_valid};
      last_q  <= {last_q[NoiseDelay-2:0], adc_mon_valid && last_beat};
    end
  end

  // Accumulate and close window
  logic [  TotalWidth:0] noise_next;
  logic [  TotalWidth:0] power_next;
  logic [TotalWidth-1:0] noise_sum_q;
  logic [TotalWidth-1:0] power_sum_q;

  assign noise_next = {1'b0, noise_sum_q} + (TotalWidth + 1)'(noise_beat_q);
  assign power_next = {1'b0, power_sum_q} + (TotalWidth + 1)'(power_beat_q[AlignDelay-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_sum_q <= '0;
      power_sum_q <= '0;
      total_valid <= 1'b0;
      noise_total <= '0;
      power_total <= '0;
    end else if (ctl_dp_reset) begin
      noise_sum_q <= '0;
      power_sum_q <= '0;
      total_valid <= 1'b0;
      noise_total <= '0;
      power_total <= '0;
    end else begin
      total_valid <= valid_q[NoiseDelay-1] && last_q[NoiseDelay-1];
      if (valid_q[NoiseDelay-1]) begin
        if (last_q[NoiseDelay-1]) begin
          noise_sum_q <= '0;
          power_sum_q <= '0;
          noise_total <= (noise_next[TotalWidth] ? '1 : noise_next[TotalWidth-1:0]) >> NoiseShift;
          power_total <= power_next[TotalWidth] ? '1 : power_next[TotalWidth-1:0];
        end else begin
          noise_sum_q <= noise_next[TotalWidth] ? '1 : noise_next[TotalWidth-1:0];
          power_sum_q <= power_next[TotalWidth] ? '1 : power_next[TotalWidth-1:0];
        end
      end
    end
  end

endmodule
