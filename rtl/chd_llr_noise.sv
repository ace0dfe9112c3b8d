// Noise variance from known symbols

module chd_llr_noise
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int ScaleWidth = 20
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  clear,
    input  logic                                                  beat_valid,
    input  symbol_t [          Pols-1:0][SymbolsPerBeat-1:0]      beat_symbol,
    input  logic    [SymbolsPerBeat-1:0]                          beat_pilot,
    input  logic    [          Pols-1:0][SymbolsPerBeat-1:0][1:0] beat_reference,
    input  logic                                                  beat_sf_start,
    input  mode_t                                                 beat_mode,
    input  logic                                                  frame_locked,
    input  logic                                                  ring_clear,
    input  logic                                                  scale_taken,
    output logic                                                  scale_ready,
    output logic    [    ScaleWidth-1:0]                          scale,
    output logic    [              15:0]                          variance,
    output logic                                                  variance_valid,
    output llr_ring_t                                             ring
);

  localparam int P = SymbolsPerBeat;
  localparam int Terms = 4 * P;
  localparam int ErrorWidth = 11;
  localparam int SquareWidth = 2 * ErrorWidth;
  localparam int TreeLevels = $clog2(Terms);
  localparam int BeatSumWidth = SquareWidth + TreeLevels;
  localparam int EnergyWidth = 32;
  localparam int TreeSumWidth = ErrorWidth + TreeLevels;
  localparam int Delay = 4 + TreeLevels;
  localparam int HalfEnergy = EnergyWidth / 2;
  localparam int ScaleSteps = ScaleWidth;
  localparam logic [EnergyWidth-1:0] ScaleRemainder = EnergyWidth'(764) << (28 - ScaleSteps);
  localparam logic [12:0] VarianceDivisorQpsk = 13'd3056;
  localparam logic [12:0] VarianceDivisor16qam = 13'd6876;
  localparam logic signed [EqWidth:0] ErrorMax = (EqWidth + 1)'((1 << ErrorWidth) - 1);
  localparam int Known = 2 * P;
  localparam int CountLevels = $clog2(Known);
  localparam int CountWidth = CountLevels + 1;
  localparam int CountPad = Delay - 1 - CountLevels;
  localparam int SuperframeCountWidth = 9;
  localparam int RingVarianceWidth = 12;


  typedef logic signed [EqWidth:0] error_t;

  error_t [Terms-1:0] error_n1;
  logic [2*P-1:0] known_n1;
  logic [Terms-1:0][ErrorWidth-1:0] magnitude_n2;
  logic [Terms-1:0][SquareWidth-1:0] square_n3;
  logic [Terms-1:0][ErrorWidth-1:0] square_low_n3;
  logic [Terms-1:0][ErrorWidth-1:0] square_high_n3;
  logic [TreeSumWidth-1:0] tree_low;
  logic [TreeSumWidth-1:0] tree_high;
  logic [BeatSumWidth-1:0] beat_sum;
  logic [Delay-1:0] valid_q;
  logic [Delay-1:0] sf_start_q;
  logic [Delay-1:0] mode_q;
  logic [HalfEnergy-1:0] energy_low_q;
  logic [HalfEnergy-1:0] energy_high_q;
  logic energy_carry_q;
  logic energy_full_q;
  logic [HalfEnergy:0] low_sum;
  logic [HalfEnergy:0] high_sum;
  logic started_q;
  mode_t energy_mode_q;
  logic divide_start;
  logic [HalfEnergy:0] closed_high;
  logic [EnergyWidth-1:0] divide_energy;
  logic [EnergyWidth-1:0] divide_energy_q;
  logic small_energy_q;
  mode_t divide_mode_q;
  logic scale_done;
  logic variance_done;
  logic [ScaleWidth-1:0] scale_quotient;
  logic [15:0] variance_quotient;
  logic tree_valid;
  logic tree_sf_start;

  logic [Known-1:0] quadrant_error_n1;

  // Form pilot point errors
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int index = 0; index < P; index++) begin
        logic signed [EqWidth:0] level;
        logic [1:0] quadrant;
        logic re_positive;
        logic im_positive;
        level = (beat_mode == Mode16qam) ? (EqWidth + 1)'(3 * QamUnit) : (EqWidth + 1)'(QpskLevel);
        quadrant = beat_reference[pol][index];
        re_positive = (quadrant == 2'd0 || quadrant == 2'd3);
        im_positive = (quadrant == 2'd0 || quadrant == 2'd1);
        error_n1[2*(pol*P+index)] <= (EqWidth + 1)'(beat_symbol[pol][index].re)
            - (re_positive ? level : -level);
        error_n1[2*(pol*P+index)+1] <= (EqWidth + 1)'(beat_symbol[pol][index].im)
            - (im_positive ? level : -level);
        known_n1[pol*P+index] <= beat_pilot[index];
        quadrant_error_n1[pol*P+index] <= beat_pilot[index]
            && ((beat_symbol[pol][index].re[EqWidth-1] == re_positive)
            || (beat_symbol[pol][index].im[EqWidth-1] == im_positive));
      end
    end
  end

  // Count pilot errors of the beat, one adder level per stage, delayed to meet the energy tree
  logic [CountWidth-1:0] count_level[1:CountLevels][Known/2];
  logic [CountWidth-1:0] count_delay[CountPad+1];
  logic [CountWidth-1:0] beat_errors;

  always_ff @(posedge clk) begin
    for (int index = 0; index < Known / 2; index++) begin
      count_level[1][index] <= CountWidth'(quadrant_error_n1[2*index])
          + CountWidth'(quadrant_error_n1[2*index+1]);
    end
    for (int level = 2; level <= CountLevels; level++) begin
      for (int index = 0; index < (Known >> level); index++) begin
        count_level[level][index] <= count_level[level-1][2*index] + count_level[level-1][2*index+1];
      end
    end
  end

  assign count_delay[0] = count_level[CountLevels][0];

  for (genvar stage = 1; stage <= CountPad; stage++) begin : g_count_delay
    always_ff @(posedge clk) begin
      count_delay[stage] <= count_delay[stage-1];
    end
  end

  assign beat_errors = count_delay[CountPad];

  // Take saturated magnitudes
  always_ff @(posedge clk) begin
    for (int term = 0; term < Terms; term++) begin
      error_t error;
      error = error_n1[term];
      if (!known_n1[term/2]) begin
        magnitude_n2[term] <= '0;
      end else if (error > ErrorMax || error < -ErrorMax) begin
        magnitude_n2[term] <= ErrorWidth'(ErrorMax);
      end else begin
        magnitude_n2[term] <= ErrorWidth'(error < 0 ? -error : error);
      end
    end
  end

  // Square every component
  always_ff @(posedge clk) begin
    for (int term = 0; term < Terms; term++) begin
      square_n3[term] <= magnitude_n2[term] * magnitude_n2[term];
    end
  end

  // Sum the low and high halves of the squares in two trees, so that every
  // level adds half as many bits, and join them in a stage of their own
  always_comb begin
    for (int term = 0; term < Terms; term++) begin
      square_low_n3[term]  = square_n3[term][ErrorWidth-1:0];
      square_high_n3[term] = square_n3[term][SquareWidth-1:ErrorWidth];
    end
  end

  chd_sum_tree #(
      .Count  (Terms),
      .InWidth(ErrorWidth)
  ) u_tree_low (
      .clk    (clk),
      .operand(square_low_n3),
      .sum    (tree_low)
  );

  chd_sum_tree #(
      .Count  (Terms),
      .InWidth(ErrorWidth)
  ) u_tree_high (
      .clk    (clk),
      .operand(square_high_n3),
      .sum    (tree_high)
  );

  always_ff @(posedge clk) begin
    beat_sum <= (BeatSumWidth'(tree_high) << ErrorWidth) + BeatSumWidth'(tree_low);
  end

  // Delay flags beside tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      sf_start_q <= '0;
      mode_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
      sf_start_q <= '0;
      mode_q <= '0;
    end else begin
      valid_q <= {valid_q[Delay-2:0], beat_valid};
      sf_start_q <= {sf_start_q[Delay-2:0], beat_valid && beat_sf_start};
      mode_q <= {mode_q[Delay-2:0], beat_mode == Mode16qam};
    end
  end

  assign tree_valid = valid_q[Delay-1];
  assign tree_sf_start = sf_start_q[Delay-1];

  // Accumulate in two halves with the carry between them registered, so that
  // each cycle holds a carry chain of half the sum's width. The last carry and
  // the saturation are resolved when the sum is closed.
  assign low_sum = {1'b0, energy_low_q} + (HalfEnergy + 1)'(beat_sum[HalfEnergy-1:0]);
  assign high_sum = {1'b0, energy_high_q} + (HalfEnergy + 1)'(beat_sum >> HalfEnergy)
      + (HalfEnergy + 1)'(energy_carry_q);

  // Close sum at superframe start
  assign divide_start = tree_valid && tree_sf_start && started_q;

  // Count pilot errors of the superframe, saturating
  logic [SuperframeCountWidth-1:0] superframe_errors_q;
  logic [SuperframeCountWidth:0] error_total;
  logic errors_pass_q;

  assign error_total = {1'b0, superframe_errors_q} + (SuperframeCountWidth + 1)'(beat_errors);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      superframe_errors_q <= '0;
      errors_pass_q <= 1'b0;
    end else if (clear) begin
      superframe_errors_q <= '0;
      errors_pass_q <= 1'b0;
    end else if (tree_valid) begin
      if (tree_sf_start) begin
        superframe_errors_q <= SuperframeCountWidth'(beat_errors);
        if (started_q) begin
          errors_pass_q <= superframe_errors_q <= SuperframeCountWidth'(RingPilotErrorLimit);
        end
      end else if (error_total[SuperframeCountWidth]) begin
        superframe_errors_q <= '1;
      end else begin
        superframe_errors_q <= error_total[SuperframeCountWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_low_q <= '0;
      energy_high_q <= '0;
      energy_carry_q <= 1'b0;
      energy_full_q <= 1'b0;
      started_q <= 1'b0;
      energy_mode_q <= ModeQpsk;
      divide_mode_q <= ModeQpsk;
    end else if (clear) begin
      energy_low_q <= '0;
      energy_high_q <= '0;
      energy_carry_q <= 1'b0;
      energy_full_q <= 1'b0;
      started_q <= 1'b0;
      energy_mode_q <= ModeQpsk;
      divide_mode_q <= ModeQpsk;
    end else if (tree_valid) begin
      if (tree_sf_start) begin
        energy_low_q <= beat_sum[HalfEnergy-1:0];
        energy_high_q <= HalfEnergy'(beat_sum >> HalfEnergy);
        energy_carry_q <= 1'b0;
        energy_full_q <= 1'b0;
        started_q <= 1'b1;
        energy_mode_q <= mode_t'(mode_q[Delay-1]);
        if (started_q) begin
          divide_mode_q <= energy_mode_q;
        end
      end else begin
        energy_low_q   <= low_sum[HalfEnergy-1:0];
        energy_carry_q <= low_sum[HalfEnergy];
        energy_high_q  <= high_sum[HalfEnergy-1:0];
        energy_full_q  <= energy_full_q || high_sum[HalfEnergy];
      end
    end
  end

  // Add last carry and saturate
  assign closed_high = {1'b0, energy_high_q} + (HalfEnergy + 1)'(energy_carry_q);
  assign divide_energy = (energy_full_q || closed_high[HalfEnergy]) ? '1
      : {closed_high[HalfEnergy-1:0], energy_low_q};

  logic divide_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_start_q  <= 1'b0;
      divide_energy_q <= '0;
      small_energy_q  <= 1'b0;
    end else if (clear) begin
      divide_start_q  <= 1'b0;
      divide_energy_q <= '0;
      small_energy_q  <= 1'b0;
    end else begin
      divide_start_q <= divide_start;
      if (divide_start) begin
        divide_energy_q <= divide_energy;
      end
      if (divide_start_q) begin
        small_energy_q <= divide_energy_q <= ScaleRemainder;
      end
    end
  end

  // Start the scale division after the first steps, whose quotient bits are
  // zero once the energy exceeds the seeded remainder. A smaller energy gives
  // the largest scale.
  chd_llr_divider #(
      .NumeratorWidth  (ScaleSteps),
      .DenominatorWidth(EnergyWidth),
      .QuotientWidth   (ScaleWidth)
  ) u_scale_divider (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .start          (divide_start_q),
      .numerator      ('0),
      .denominator    (divide_energy_q),
      .remainder_start(ScaleRemainder),
      .done           (scale_done),
      .quotient       (scale_quotient)
  );

  chd_llr_divider #(
      .NumeratorWidth  (EnergyWidth),
      .DenominatorWidth(13),
      .QuotientWidth   (16)
  ) u_variance_divider (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .start          (divide_start_q),
      .numerator      (divide_energy_q),
      .denominator    (divide_mode_q == Mode16qam ? VarianceDivisor16qam : VarianceDivisorQpsk),
      .remainder_start('0),
      .done           (variance_done),
      .quotient       (variance_quotient)
  );

  // Hold the results until the next superframe takes them. The tree and the
  // 40 cycles of the scale divider take about 55 cycles, which is inside the
  // 64-beat superframe at P = 128, so a scale is always ready one superframe
  // later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_ready <= 1'b0;
      scale <= '0;
      variance <= '0;
      variance_valid <= 1'b0;
    end else if (clear) begin
      scale_ready <= 1'b0;
      scale <= '0;
      variance <= '0;
      variance_valid <= 1'b0;
    end else begin
      if (scale_done) begin
        scale_ready <= 1'b1;
        scale <= small_energy_q ? '1 : scale_quotient;
      end else if (scale_taken) begin
        scale_ready <= 1'b0;
      end
      if (variance_done) begin
        variance <= variance_quotient;
        variance_valid <= 1'b1;
      end
    end
  end

  // Track clean superframes in the first stage. A clear event, a lost frame lock or a mode
  // change between beats spoils the superframe in progress and any estimate not yet handed
  // over, and drops the valid bit.
  logic ring_event;
  logic mode_seen_q;
  mode_t last_mode_q;
  logic superframe_clean_q;
  logic ring_pending_q;
  logic ring_take_q;
  logic [RingVarianceWidth-1:0] ring_variance_q;

  assign ring_event = !frame_locked || ring_clear
      || (beat_valid && mode_seen_q && (beat_mode != last_mode_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_seen_q <= 1'b0;
      last_mode_q <= ModeQpsk;
    end else if (clear) begin
      mode_seen_q <= 1'b0;
      last_mode_q <= ModeQpsk;
    end else if (beat_valid) begin
      mode_seen_q <= 1'b1;
      last_mode_q <= beat_mode;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      superframe_clean_q <= 1'b0;
      ring_pending_q <= 1'b0;
    end else if (clear || ring_event) begin
      superframe_clean_q <= 1'b0;
      ring_pending_q <= 1'b0;
    end else if (beat_valid && beat_sf_start) begin
      superframe_clean_q <= 1'b1;
      ring_pending_q <= superframe_clean_q && (last_mode_q == Mode16qam);
    end else if (variance_done) begin
      ring_pending_q <= 1'b0;
    end
  end

  // Clamp the estimate to the ring rule's SNR range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_take_q <= 1'b0;
      ring_variance_q <= '0;
    end else if (clear) begin
      ring_take_q <= 1'b0;
      ring_variance_q <= '0;
    end else begin
      ring_take_q <= variance_done && ring_pending_q && errors_pass_q
          && (divide_mode_q == Mode16qam) && !ring_event;
      if (variance_done) begin
        if (variance_quotient > 16'(RingVarianceMax)) begin
          ring_variance_q <= RingVarianceWidth'(RingVarianceMax);
        end else if (variance_quotient < 16'(RingVarianceMin)) begin
          ring_variance_q <= RingVarianceWidth'(RingVarianceMin);
        end else begin
          ring_variance_q <= RingVarianceWidth'(variance_quotient);
        end
      end
    end
  end

  // Convert to the equalizer's output scale. The constant 2^20 + 2^17 - 2^3 is
  // 18 * 2^16 over the gain of the two compensated CORDICs, and its correction
  // term stays below half an LSB over the clamped range, so the rounded product
  // is exactly 18 times the estimate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring <= '0;
    end else if (clear) begin
      ring <= '0;
    end else if (ring_event) begin
      ring.valid <= 1'b0;
    end else if (ring_take_q) begin
      ring.valid  <= 1'b1;
      ring.offset <= (RingOffsetWidth'(ring_variance_q) << 4) + (RingOffsetWidth'(ring_variance_q) << 1);
    end
  end

endmodule
