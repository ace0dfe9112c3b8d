// 2x2 adaptive equalizer

module chd_mimo
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ctl_dp_reset,
    input  commit_t                                     ctl_dp_commit,
    input  mimo_cfg_t                                   ctl_mimo_cfg,
    input  mimo_ctrl_t                                  ctl_mimo_ctrl,
    input  llr_ring_t                                   llr_mimo_ring,
    input  logic                                        tr_mimo_valid,
    input  sample_t      [Pols-1:0][       Samples-1:0] tr_mimo_sample,
    input  beat_tag_t                                   tr_mimo_tag,
    input  logic                                        fsync_mimo_singularity,
    output logic                                        mimo_foe_valid,
    output symbol_t      [Pols-1:0][SymbolsPerBeat-1:0] mimo_foe_symbol,
    output beat_tag_t                                   mimo_foe_tag,
    output mimo_status_t                                mimo_ctl_status
);

  localparam int P = SymbolsPerBeat;
  localparam int Log2Symbols = $clog2(P);
  localparam int ExtSamples = Samples + HistorySamples;
  localparam int GradientOperands = 2 * P;
  localparam int GradientStages = csa_stages(GradientOperands, SumLevelsPerStage);
  localparam int StepStage = GradientStage + GradientStages + 1;
  localparam int UpdateStage = StepStage + 1;
  localparam int CoarseWidth = XgWidth - 1;
  localparam int TapCopies = (P + TapCopySymbols - 1) / TapCopySymbols;
  localparam int WindowCopies = P / WindowCopySymbols;
  localparam int DispersionWidth = DgWidth + Log2Symbols - 1;
  localparam int DispersionStages = csa_stages(P, GradientLevelsPerStage);
  localparam int PowerAverageWidth = 16;
  localparam int CfgWidth = $bits(mimo_cfg_t);
  localparam int RingCopySymbols = 8;
  localparam int RingCopies = (P + RingCopySymbols - 1) / RingCopySymbols;

  // Committed configuration
  logic [CfgWidth-1:0] cfg_active;
  mimo_cfg_t cfg_now;
  mimo_cfg_t cfg_q[1:UpdateStage];

  chd_cfg_commit #(
      .Width    (CfgWidth),
      .OutDomain(1'b1)
  ) u_cfg_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_mimo_cfg),
      .beat_valid   (tr_mimo_valid),
      .beat_tag     (tr_mimo_tag),
      .cfg_active   (cfg_active)
  );

  assign cfg_now = mimo_cfg_t'(cfg_active);

  // Ring powers from the noise estimate, with a copy per group of error slices
  ring_power_t ring_nominal;
  ring_power_t ring_q;
  logic ring_valid_q;
  logic [RingOffsetWidth-1:0] ring_offset_q;
  ring_power_t [RingCopies-1:0] ring_copy_q;
  logic [RingPowerWidth-1:0] ring_raise;

  assign ring_nominal = '{
          inner: RingPowerWidth'(RingInner),
          middle: RingPowerWidth'(RingMiddle),
          outer: RingPowerWidth'(RingOuter),
          low_limit: RingPowerWidth'(RingLowLimit),
          high_limit: RingPowerWidth'(RingHighLimit)
      };

  // Raise the ring powers by three offsets, the thresholds by one
  assign ring_raise = RingPowerWidth'(llr_mimo_ring.offset) + (RingPowerWidth'(llr_mimo_ring.offset) << 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= ring_nominal;
      ring_valid_q <= 1'b0;
      ring_offset_q <= '0;
      ring_copy_q <= {RingCopies{ring_nominal}};
    end else if (ctl_dp_reset) begin
      ring_q <= ring_nominal;
      ring_valid_q <= 1'b0;
      ring_offset_q <= '0;
      ring_copy_q <= {RingCopies{ring_nominal}};
    end else begin
      ring_q.inner <= ring_nominal.inner + ring_raise;
      ring_q.middle <= ring_nominal.middle + ring_raise;
      ring_q.outer <= ring_nominal.outer + ring_raise;
      ring_q.low_limit <= ring_nominal.low_limit + RingPowerWidth'(llr_mimo_ring.offset);
      ring_q.high_limit <= ring_nominal.high_limit + RingPowerWidth'(llr_mimo_ring.offset);
      ring_valid_q <= llr_mimo_ring.valid;
      ring_offset_q <= llr_mimo_ring.offset;
      ring_copy_q <= {RingCopies{ring_q}};
    end
  end

  // Beat pipeline
  logic [UpdateStage:0] valid_q;
  beat_tag_t tag_q[0:StepStage];
  logic rde_q[MagnitudeStage:StepStage];
  logic track_q[MagnitudeStage:StepStage];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_reset) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[UpdateStage-1:0], tr_mimo_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (tr_mimo_valid) begin
      tag_q[0] <= tr_mimo_tag;
    end
    for (int stage = 1; stage <= StepStage; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
    if (valid_q[0]) begin
      cfg_q[1] <= cfg_now;
    end
    for (int stage = 2; stage <= UpdateStage; stage++) begin
      if (valid_q[stage-1]) begin
        cfg_q[stage] <= cfg_q[stage-1];
      end
    end
    if (valid_q[MagnitudeStage-1]) begin
      rde_q[MagnitudeStage] <= (cfg_q[MagnitudeStage-1].mode == Mode16qam)
          && ctl_mimo_ctrl.rde_enable && ring_valid_q;
      track_q[MagnitudeStage] <= ctl_mimo_ctrl.track;
    end
    for (int stage = MagnitudeStage + 1; stage <= StepStage; stage++) begin
      if (valid_q[stage-1]) begin
        rde_q[stage]   <= rde_q[stage-1];
        track_q[stage] <= track_q[stage-1];
      end
    end
  end

  // Input samples and sums
  sample_t [Pols-1:0][Pols-1:0][ExtSamples-1:0] ext;
  logic [Pols-1:0][Pols-1:0][ExtSamples-1:0][SampleSumWidth-1:0] ext_sum;
  logic [1:0][Pols-1:0][ExtSamples-1:0][CoarseWidth-1:0] coarse_in;
  logic [1:0][Pols-1:0][ExtSamples-1:0][CoarseWidth-1:0] coarse_out;

  // Keep one copy of the input registers per output polarization to halve their fan-out into
  // the window copies
  for (genvar out_pol = 0; out_pol < Pols; out_pol++) begin : g_input
    (* keep *) sample_t [Pols-1:0][HistorySamples-1:0] history_q;
    (* keep *) logic [Pols-1:0][HistorySamples-1:0][SampleSumWidth-1:0] history_sum_q;
    (* keep *) sample_t [Pols-1:0][Samples-1:0] current_q;
    (* keep *) logic [Pols-1:0][Samples-1:0][SampleSumWidth-1:0] current_sum_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history_q <= '0;
        history_sum_q <= '0;
      end else if (ctl_dp_reset) begin
        history_q <= '0;
        history_sum_q <= '0;
      end else if (valid_q[0]) begin
        for (int pol = 0; pol < Pols; pol++) begin
          for (int index = 0; index < HistorySamples; index++) begin
            history_q[pol][index] <= current_q[pol][Samples-HistorySamples+index];
            history_sum_q[pol][index] <= current_sum_q[pol][Samples-HistorySamples+index];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (tr_mimo_valid) begin
        for (int pol = 0; pol < Pols; pol++) begin
          for (int index = 0; index < Samples; index++) begin
            current_q[pol][index] <= tr_mimo_sample[pol][index];
            current_sum_q[pol][index] <= SampleSumWidth'($signed(
                tr_mimo_sample[pol][index].re
            )) + SampleSumWidth'($signed(
                tr_mimo_sample[pol][index].im
            ));
          end
        end
      end
    end

    always_comb begin
      for (int pol = 0; pol < Pols; pol++) begin
        ext[out_pol][pol] = {current_q[pol], history_q[pol]};
        ext_sum[out_pol][pol] = {current_sum_q[pol], history_sum_q[pol]};
      end
    end
  end

  // Delay sample bits to the error stage
  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int index = 0; index < ExtSamples; index++) begin
        coarse_in[0][pol][index] = ext[0][pol][index].re[SampleWidth-1:XgShift];
        coarse_in[1][pol][index] = ext[0][pol][index].im[SampleWidth-1:XgShift];
      end
    end
  end

  chd_delay_line #(
      .Delay(ErrorStage - 1),
      .Width($bits(coarse_in))
  ) u_coarse_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (1'b0),
      .step    (1'b1),
      .in_data (coarse_in),
      .out_data(coarse_out)
  );

  // Taps and filter copies
  tap_t [Filters-1:0][Taps-1:0] tap;
  tap_t [TapCopies-1:0][Filters-1:0][Taps-1:0] filter_tap;
  logic [TapCopies-1:0][Filters-1:0][Taps-1:0][TapSumWidth-1:0] filter_sum;
  logic [TapCopies-1:0][Filters-1:0][Taps-1:0][TapSumWidth-1:0] filter_diff;

  // Window copies
  sample_t [Pols-1:0][WindowCopies-1:0][Pols-1:0][WindowCopySamples-1:0] window_copy;
  logic [Pols-1:0][WindowCopies-1:0][Pols-1:0][WindowCopySamples-1:0][SampleSumWidth-1:0] window_copy_sum;

  if (P % WindowCopySymbols != 0) begin : g_window_groups
    $error("chd_mimo: %0d symbols do not split into window copies of %0d", P, WindowCopySymbols);
  end

  // Register the samples once per group of filter slices, so that the path into a slice port
  // starts at a register with a small fan-out
  for (genvar out_pol = 0; out_pol < Pols; out_pol++) begin : g_window_pol
    for (genvar copy = 0; copy < WindowCopies; copy++) begin : g_copy
      localparam int First = 2 * WindowCopySymbols * copy;

      (* keep *) sample_t [Pols-1:0][WindowCopySamples-1:0] sample_q;
      (* keep *) logic [Pols-1:0][WindowCopySamples-1:0][SampleSumWidth-1:0] sample_sum_q;

      always_ff @(posedge clk) begin
        if (valid_q[WindowStage-1]) begin
          for (int pol = 0; pol < Pols; pol++) begin
            for (int index = 0; index < WindowCopySamples; index++) begin
              sample_q[pol][index] <= ext[out_pol][pol][First+index];
              sample_sum_q[pol][index] <= ext_sum[out_pol][pol][First+index];
            end
          end
        end
      end

      assign window_copy[out_pol][copy] = sample_q;
      assign window_copy_sum[out_pol][copy] = sample_sum_q;
    end
  end

  // Filter groups
  localparam int FilterGroups = P / FilterGroupSymbols;
  localparam int GroupedSymbols = FilterGroups * FilterGroupSymbols;

  for (genvar out_pol = 0; out_pol < Pols; out_pol++) begin : g_out_pol
    for (genvar group = 0; group < FilterGroups; group++) begin : g_group
      localparam int FirstSymbol = FilterGroupSymbols * group;
      localparam int FirstCopy = GroupWindowCopies * group;
      localparam int FirstTapCopy = GroupTapCopies * group;

      tap_t [GroupTapCopies-1:0][Pols-1:0][Taps-1:0] group_tap;
      logic [GroupTapCopies-1:0][Pols-1:0][Taps-1:0][TapSumWidth-1:0] group_sum;
      logic [GroupTapCopies-1:0][Pols-1:0][Taps-1:0][TapSumWidth-1:0] group_diff;

      // Pick this output's two filters from the group's tap copies
      for (genvar copy = 0; copy < GroupTapCopies; copy++) begin : g_tap_copy
        assign group_tap[copy]  = filter_tap[FirstTapCopy+copy][2*out_pol+1:2*out_pol];
        assign group_sum[copy]  = filter_sum[FirstTapCopy+copy][2*out_pol+1:2*out_pol];
        assign group_diff[copy] = filter_diff[FirstTapCopy+copy][2*out_pol+1:2*out_pol];
      end

      chd_mimo_filter_group u_group (
          .clk            (clk),
          .stage_enable   (valid_q[FilterLatency-2:WindowStage]),
          .window_copy    (window_copy[out_pol][FirstCopy+GroupWindowCopies-1:FirstCopy]),
          .window_copy_sum(window_copy_sum[out_pol][FirstCopy+GroupWindowCopies-1:FirstCopy]),
          .filter_tap     (group_tap),
          .filter_sum     (group_sum),
          .filter_diff    (group_diff),
          .symbol         (mimo_foe_symbol[out_pol][FirstSymbol+FilterGroupSymbols-1:FirstSymbol])
      );
    end

    // Give the symbols past the last whole group a slice each. This happens only when P is not
    // a multiple of the group size.
    for (genvar symbol = GroupedSymbols; symbol < P; symbol++) begin : g_symbol
      localparam int Copy = symbol / WindowCopySymbols;
      localparam int Offset = 2 * (symbol % WindowCopySymbols);

      sample_t [Pols-1:0][Taps-1:0] window;
      logic [Pols-1:0][Taps-1:0][SampleSumWidth-1:0] window_sum;

      always_comb begin
        for (int pol = 0; pol < Pols; pol++) begin
          for (int index = 0; index < Taps; index++) begin
            window[pol][index] = window_copy[out_pol][Copy][pol][Offset+index];
            window_sum[pol][index] = window_copy_sum[out_pol][Copy][pol][Offset+index];
          end
        end
      end

      chd_mimo_filter_slice u_filter (
          .clk         (clk),
          .stage_enable(valid_q[FilterLatency-2:WindowStage]),
          .window      (window),
          .window_sum  (window_sum),
          .tap         (filter_tap[symbol/TapCopySymbols][2*out_pol+1:2*out_pol]),
          .tap_sum     (filter_sum[symbol/TapCopySymbols][2*out_pol+1:2*out_pol]),
          .tap_diff    (filter_diff[symbol/TapCopySymbols][2*out_pol+1:2*out_pol]),
          .symbol      (mimo_foe_symbol[out_pol][symbol])
      );
    end
  end

  assign mimo_foe_valid = valid_q[FilterLatency-1];
  assign mimo_foe_tag   = tag_q[FilterLatency-1];

  // Error slices
  logic [Pols-1:0][P-1:0][ZgWidth-1:0] reduced_re;
  logic [Pols-1:0][P-1:0][ZgWidth-1:0] reduced_im;
  logic [Pols-1:0][P-1:0][PowerWidth-1:0] power;
  logic [Pols-1:0][P-1:0][ErrorWidth-1:0] error_re;
  logic [Pols-1:0][P-1:0][ErrorWidth-1:0] error_im;
  logic [Pols-1:0][P-1:0][ErrorSumWidth-1:0] error_sum;
  logic [Pols-1:0][P-1:0][DgWidth-2:0] dispersion;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_error_pol
    for (genvar symbol = 0; symbol < P; symbol++) begin : g_symbol
      chd_mimo_error_slice u_error (
          .clk         (clk),
          .stage_enable(valid_q[ErrorStage-1:FilterLatency-1]),
          .symbol      (mimo_foe_symbol[pol][symbol]),
          .mode        (cfg_q[DistanceStage-1].mode),
          .rde         (rde_q[ErrorStage-1]),
          .ring        (ring_copy_q[symbol/RingCopySymbols]),
          .reduced_re  (reduced_re[pol][symbol]),
          .reduced_im  (reduced_im[pol][symbol]),
          .power       (power[pol][symbol]),
          .error_re    (error_re[pol][symbol]),
          .error_im    (error_im[pol][symbol]),
          .error_sum   (error_sum[pol][symbol]),
          .dispersion  (dispersion[pol][symbol])
      );
    end
  end

  // Reduced gradient samples
  logic [Pols-1:0][Pols-1:0][ExtSamples-1:0][XgWidth-1:0] xg_re;
  logic [Pols-1:0][Pols-1:0][ExtSamples-1:0][  XgWidth:0] xg_nsum;
  logic [Pols-1:0][Pols-1:0][ExtSamples-1:0][  XgWidth:0] xg_diff;

  for (genvar out_pol = 0; out_pol < Pols; out_pol++) begin : g_xg
    (* keep *)logic [Pols-1:0][ExtSamples-1:0][XgWidth-1:0] xg_re_q;
    (* keep *)logic [Pols-1:0][ExtSamples-1:0][  XgWidth:0] xg_nsum_q;
    (* keep *)logic [Pols-1:0][ExtSamples-1:0][  XgWidth:0] xg_diff_q;

    always_ff @(posedge clk) begin
      if (valid_q[ErrorStage-1]) begin
        for (int pol = 0; pol < Pols; pol++) begin
          for (int index = 0; index < ExtSamples; index++) begin
            logic signed [XgWidth-1:0] reduced_sample_re;
            logic signed [XgWidth-1:0] reduced_sample_im;
            reduced_sample_re = {coarse_out[0][pol][index], 1'b1};
            reduced_sample_im = {coarse_out[1][pol][index], 1'b1};
            xg_re_q[pol][index] <= reduced_sample_re;
            xg_nsum_q[pol][index] <= -(XgWidth + 1)'(reduced_sample_re) - (XgWidth + 1)'(reduced_sample_im);
            xg_diff_q[pol][index] <= (XgWidth + 1)'(reduced_sample_im) - (XgWidth + 1)'(reduced_sample_re);
          end
        end
      end
    end

    assign xg_re[out_pol]   = xg_re_q;
    assign xg_nsum[out_pol] = xg_nsum_q;
    assign xg_diff[out_pol] = xg_diff_q;
  end

  // Gradient and tap update per filter
  logic [3:0] mu_q;
  logic update;
  logic reseed_load;
  tap_t [Taps-1:0] reseed_yx;
  tap_t [Taps-1:0] reseed_yy;
  logic recentre_move;
  logic [Pols-1:0][ShiftChoices-1:0] move_select;
  acc_t [Filters-1:0][Taps-1:0] accumulator;
  logic tap_clear;

  // Choose the step shift a stage ahead
  always_ff @(posedge clk) begin
    if (valid_q[StepStage-2]) begin
      if (rde_q[StepStage-2]) begin
        mu_q <= cfg_q[StepStage-2].mu_rde_shift;
      end else if (track_q[StepStage-2] && (cfg_q[StepStage-2].mode == Mode16qam)) begin
        mu_q <= cfg_q[StepStage-2].mu_qam_shift;
      end else begin
        mu_q <= cfg_q[StepStage-2].mu_cma_shift;
      end
    end
  end

  assign update = valid_q[StepStage] && ctl_mimo_ctrl.update_enable;
  assign tap_clear = ctl_dp_reset || ctl_mimo_ctrl.tap_reset;

  for (genvar filter = 0; filter < Filters; filter++) begin : g_filter
    localparam int Output = (filter == FilterXx || filter == FilterXy) ? PolX : PolY;
    localparam int Input = (filter == FilterXx || filter == FilterYx) ? PolX : PolY;
    localparam int CentreResetRe = (filter == FilterXx || filter == FilterYy) ? SpikeTap : 0;

    tap_t [Taps-1:0] load_value;
    tap_t [TapCopies-1:0][Taps-1:0] copy_tap;
    logic [TapCopies-1:0][Taps-1:0][TapSumWidth-1:0] copy_sum;
    logic [TapCopies-1:0][Taps-1:0][TapSumWidth-1:0] copy_diff;

    if (filter == FilterYx) begin : g_load_yx
      assign load_value = reseed_yx;
    end else begin : g_load_yy
      assign load_value = reseed_yy;
    end

    // Make the per-filter choices here, so that the four instances take two parameter sets
    chd_mimo_filter_update #(
        .SymbolsPerBeat(P),
        .CentreResetRe (CentreResetRe)
    ) u_update (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (tap_clear),
        .term_enable (valid_q[ErrorStage]),
        .level_enable(valid_q[GradientStage+GradientStages-1:GradientStage]),
        .step_enable (valid_q[StepStage-1]),
        .error_re    (error_re[Output]),
        .error_im    (error_im[Output]),
        .error_sum   (error_sum[Output]),
        .sample_re   (xg_re[Output][Input]),
        .sample_nsum (xg_nsum[Output][Input]),
        .sample_diff (xg_diff[Output][Input]),
        .mu          (mu_q),
        .update      (update),
        .load        (reseed_load && (filter == FilterYx || filter == FilterYy)),
        .load_value  (load_value),
        .move        (recentre_move),
        .move_select (move_select[Output]),
        .accumulator (accumulator[filter]),
        .tap         (tap[filter]),
        .filter_tap  (copy_tap),
        .filter_sum  (copy_sum),
        .filter_diff (copy_diff)
    );

    for (genvar copy = 0; copy < TapCopies; copy++) begin : g_copy
      assign filter_tap[copy][filter]  = copy_tap[copy];
      assign filter_sum[copy][filter]  = copy_sum[copy];
      assign filter_diff[copy][filter] = copy_diff[copy];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Keep the accumulators for the bound checker
  logic unused_accumulator;
  assign unused_accumulator = ^accumulator;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error power per output
  logic [Pols-1:0][PowerAverageWidth-1:0] error_power;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_error_power
    logic [PowerAverageWidth-1:0] error_power_q;
    logic [P-1:0][DispersionWidth-1:0] dispersion_operand;
    logic [DispersionWidth-1:0] dispersion_sum;
    logic [DispersionWidth-1:0] dispersion_carry;
    logic [DispersionWidth-1:0] dispersion_total_q;
    logic signed [PowerAverageWidth+1:0] power_mean;
    logic signed [PowerAverageWidth+1:0] power_delta;

    for (genvar symbol = 0; symbol < P; symbol++) begin : g_operand
      assign dispersion_operand[symbol] = DispersionWidth'(dispersion[pol][symbol]);
    end

    chd_mimo_csa_tree #(
        .Operands      (P),
        .Width         (DispersionWidth),
        .LevelsPerStage(GradientLevelsPerStage)
    ) u_dispersion_tree (
        .clk         (clk),
        .level_enable(valid_q[ErrorStage+DispersionStages-1:ErrorStage]),
        .operand     (dispersion_operand),
        .sum_vector  (dispersion_sum),
        .carry_vector(dispersion_carry)
    );

    always_ff @(posedge clk) begin
      if (valid_q[ErrorStage+DispersionStages]) begin
        dispersion_total_q <= dispersion_sum + dispersion_carry;
      end
    end

    // Scale the beat mean
    assign power_mean  = (PowerAverageWidth + 2)'(dispersion_total_q) <<< (8 - Log2Symbols);
    assign power_delta = power_mean - (PowerAverageWidth + 2)'(error_power_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_power_q <= '0;
      end else if (ctl_dp_reset) begin
        error_power_q <= '0;
      end else if (valid_q[ErrorStage+DispersionStages+1]) begin
        error_power_q <= PowerAverageWidth'($signed({2'b00, error_power_q}) + (power_delta >>> 4));
      end
    end

    assign error_power[pol] = error_power_q;
  end

  // Singularity detection, re-seed and re-centre
  logic singular;
  logic rows_parallel;
  logic reseed_request;
  logic recentre_request;
  logic track_prior_q;
  shift_t [Pols-1:0] recentre_shift;
  counter_t singularity_count_q;
  counter_t recentre_count_q;

  chd_mimo_singularity #(
      .SymbolsPerBeat(P)
  ) u_singularity (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl_dp_reset),
      .restart    (reseed_load),
      .beat_valid (valid_q[MagnitudeStage]),
      .window_log2(cfg_now.singularity_window_log2),
      .threshold  (cfg_now.singularity_threshold),
      .reduced_re (reduced_re),
      .reduced_im (reduced_im),
      .power      (power),
      .singular   (singular)
  );

  assign reseed_request = ((singular && rows_parallel) || fsync_mimo_singularity)
      && cfg_now.reseed_enable && !ctl_dp_reset;

  // Re-centre when track rises on a 16QAM beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_prior_q <= 1'b0;
    end else if (ctl_dp_reset) begin
      track_prior_q <= 1'b0;
    end else if (valid_q[MagnitudeStage-1]) begin
      track_prior_q <= ctl_mimo_ctrl.track;
    end
  end

  assign recentre_request = valid_q[MagnitudeStage-1]
      && (cfg_q[MagnitudeStage-1].mode == Mode16qam) && ctl_mimo_ctrl.track && !track_prior_q
      && cfg_now.recentre_enable && !ctl_mimo_ctrl.tap_reset && !ctl_dp_reset;

  chd_mimo_centroid u_centroid (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (ctl_dp_reset),
      .reseed_request  (reseed_request),
      .recentre_request(recentre_request),
      .tap             (tap),
      .reseed_load     (reseed_load),
      .recentre_move   (recentre_move),
      .load_yx         (reseed_yx),
      .load_yy         (reseed_yy),
      .move_select     (move_select),
      .shift           (recentre_shift)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      singularity_count_q <= '0;
      recentre_count_q <= '0;
    end else if (ctl_dp_reset || ctl_mimo_ctrl.counter_clear) begin
      singularity_count_q <= '0;
      recentre_count_q <= '0;
    end else begin
      if (reseed_load && (singularity_count_q != '1)) begin
        singularity_count_q <= singularity_count_q + 1'b1;
      end
      if (recentre_move && (recentre_count_q != '1)) begin
        recentre_count_q <= recentre_count_q + 1'b1;
      end
    end
  end

  // Test the rows before a re-seed on correlation
  chd_mimo_rows u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_dp_reset),
      .threshold    (cfg_now.singularity_threshold),
      .tap          (tap),
      .rows_parallel(rows_parallel)
  );

  // Hold the latest re-centre shifts
  logic [Pols-1:0][3:0] recentre_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recentre_shift_q <= '0;
    end else if (ctl_dp_reset) begin
      recentre_shift_q <= '0;
    end else if (recentre_move) begin
      recentre_shift_q <= recentre_shift;
    end
  end

  // Read back status
  tap_t tap_readback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_readback_q <= '0;
    end else if (ctl_mimo_ctrl.tap_index < 4'(Taps)) begin
      tap_readback_q <= tap[ctl_mimo_ctrl.tap_filter][ctl_mimo_ctrl.tap_index];
    end else begin
      tap_readback_q <= '0;
    end
  end

  // Show which error each output took
  logic [Pols-1:0] rde_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rde_status_q <= '0;
    end else if (ctl_dp_reset) begin
      rde_status_q <= '0;
    end else if (valid_q[ErrorStage-1]) begin
      rde_status_q <= {Pols{rde_q[ErrorStage-1]}};
    end
  end

  assign mimo_ctl_status.tap = tap_readback_q;
  assign mimo_ctl_status.error_power = error_power;
  assign mimo_ctl_status.singularity_count = singularity_count_q;
  assign mimo_ctl_status.rde = rde_status_q;
  assign mimo_ctl_status.ring_valid = ring_valid_q;
  assign mimo_ctl_status.ring_offset = ring_offset_q;
  assign mimo_ctl_status.recentre_shift = recentre_shift_q;
  assign mimo_ctl_status.recentre_count = recentre_count_q;

endmodule
