// Acquisition sequencer

module chd_ctl_seq
  import chd_pkg::*;
  import chd_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_reset,

    // Only some fields of these sets are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input live_set_t     live_set,
    input logic          command_restart,
    input mode_t         mimo_mode,
    input logic          centre_enable,
    input logic          gearbox_event,
    input fe_status_t    fe_ctl_status,
    input cdc_status_t   cdc_ctl_status,
    input tr_status_t    tr_ctl_status,
    input mimo_status_t  mimo_ctl_status,
    input foe_status_t   foe_ctl_status,
    input fsync_status_t fsync_ctl_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output seq_outputs_t seq_outputs,
    output cd_t          seq_cd,
    output logic         frame_locked,
    output logic         ring_clear,
    output logic         event_loss_of_signal,
    output logic         event_loss_of_lock,
    output logic         event_timeout,
    output seq_report_t  seq_report
);

  localparam int CdStepCoarse = 200;
  localparam int CdStepFine = 20;
  localparam int CdRefineSpan = 100;
  localparam int MetricShift = 8;
  localparam int WindowWidth = CounterWidth + 1;
  localparam int CmaRunBeatsLog2 = 8;
  localparam int PullInLog2 = 17;

  typedef enum logic [2:0] {
    PhaseHold = 3'd0,
    PhasePreload = 3'd1,
    PhaseLoad = 3'd2,
    PhaseRun = 3'd3,
    PhaseIntegrate = 3'd4,
    PhaseDecide = 3'd5,
    PhaseNext = 3'd6,
    PhaseWait = 3'd7
  } phase_t;

  // Sampled status
  logic beat_q;
  logic [23:0] power_q;
  logic coef_busy_q;
  logic [15:0] metric_q;
  logic metric_valid_q;
  logic tr_locked_q;
  logic [Pols-1:0][15:0] error_power_q;
  logic coarse_done_q;
  freq_t nco_freq_q;
  logic fsync_locked_q;
  logic [7:0] pilot_increment_q;
  logic [7:0] pilot_error_increment_q;
  logic [15:0] los_limit_q;
  logic centre_done_q;

  // Sequencer state
  acq_step_t step_q;
  phase_t phase_q;
  logic signal_lost_q;
  logic centre_timeout_q;
  logic [31:0] step_beats_q;
  logic [15:0] phase_beats_q;
  logic [15:0] signal_beats_q;
  logic [StepCount-1:0][31:0] step_record_q;
  logic [31:0] acq_beats_q;

  // CMA convergence run and frequency guard
  logic [CmaRunBeatsLog2:0] cma_run_q;
  freq_t coarse_freq_q;
  logic guard_armed_q;
  logic [FreqWidth:PullInLog2] freq_drift_q;

  // CD scan
  cd_t cd_q;
  cd_t scan_end_q;
  cd_t best_cd_q;
  logic refine_q;
  logic first_point_q;
  logic [31:0] metric_sum_q;
  logic [15:0] metric_count_q;
  logic [31:0] best_sum_q;

  // Pilot error window
  logic [WindowWidth-1:0] window_pilots_q;
  logic [WindowWidth-1:0] window_errors_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
      power_q <= '0;
      coef_busy_q <= 1'b0;
      metric_q <= '0;
      metric_valid_q <= 1'b0;
      tr_locked_q <= 1'b0;
      error_power_q <= '0;
      coarse_done_q <= 1'b0;
      nco_freq_q <= '0;
      fsync_locked_q <= 1'b0;
      pilot_increment_q <= '0;
      pilot_error_increment_q <= '0;
      los_limit_q <= live_reset_value().los_beats - 1'b1;
      centre_done_q <= 1'b0;
    end else begin
      beat_q <= fe_ctl_status.power_valid;
      power_q <= fe_ctl_status.power;
      coef_busy_q <= cdc_ctl_status.coef_busy;
      metric_q <= tr_ctl_status.metric[MetricShift+:16];
      metric_valid_q <= tr_ctl_status.metric_valid;
      tr_locked_q <= tr_ctl_status.locked;
      error_power_q <= mimo_ctl_status.error_power;
      coarse_done_q <= foe_ctl_status.coarse_done;
      nco_freq_q <= foe_ctl_status.nco_freq;
      fsync_locked_q <= fsync_ctl_status.locked;
      pilot_increment_q <= fsync_ctl_status.pilot_increment;
      pilot_error_increment_q <= fsync_ctl_status.pilot_error_increment;
      centre_done_q <= cdc_ctl_status.centre_done;

      // Loss-of-signal limit
      los_limit_q <= (live_set.los_beats == '0) ? '0 : live_set.los_beats - 1'b1;
    end
  end

  // Step limits
  acq_step_t scan_step;
  acq_step_t first_step;
  acq_step_t relock_step;
  logic in_acquisition;
  logic [31:0] step_timeout;
  logic timeout_hit;
  logic settled;
  logic held;
  logic phase_beat;
  logic [15:0] cma_threshold;
  logic [Pols-1:0] output_converged;
  logic cma_converged;
  logic low_beat;
  logic signal_count_done;
  logic loss_detect;
  logic signal_back;

  assign scan_step = live_set.cd_fixed ? StepClock : StepCdScan;
  assign first_step = centre_enable ? StepCentre : scan_step;
  assign relock_step = (live_set.relock_step == StepCdScan) ? first_step : live_set.relock_step;
  assign in_acquisition = ((step_q >= StepCdScan) && (step_q <= StepFrame)) || (step_q == StepCentre);

  always_comb begin
    step_timeout = '0;
    for (int step = 0; step < StepCount - 2; step++) begin
      if (step_q == acq_step_t'(step + 1)) step_timeout = live_set.timeout[step];
    end
    if (step_q == StepCentre) step_timeout = live_set.timeout[TimeoutCentre];
  end

  // The timeout and pilot error compares are registered to keep them off the next-step path
  logic timeout_reached_q;
  logic rate_lost_q;
  logic drift_reached_q;
  logic freq_rejected;

  assign timeout_hit = in_acquisition && timeout_reached_q;
  assign freq_rejected = guard_armed_q && drift_reached_q;
  assign settled = (phase_beats_q >= live_set.settle_beats);
  assign held = (phase_beats_q >= live_set.clock_hold);

  // Skip stale coefficient beats
  assign phase_beat = beat_q && !(coef_busy_q && ((step_q == StepCdScan) || (step_q == StepClock)));
  assign cma_threshold = (mimo_mode == Mode16qam) ? live_set.cma_threshold_16qam
      : live_set.cma_threshold;

  // Judge each output alone
  for (genvar pol = 0; pol < Pols; pol++) begin : g_converged
    assign output_converged[pol] = (error_power_q[pol] < cma_threshold);
  end

  assign cma_converged = &output_converged;

  // Count converged beats in a row
  logic cma_counting;
  logic cma_run_done;

  assign cma_counting = (step_q == StepCma) && (phase_q == PhaseRun) && settled && beat_q;
  assign cma_run_done = cma_run_q[CmaRunBeatsLog2];

  // Fine loop drift outside the pull-in range
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FreqWidth:0] freq_drift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drift_outside;
  logic coarse_taken;

  assign freq_drift = (FreqWidth + 1)'(nco_freq_q) - (FreqWidth + 1)'(coarse_freq_q);
  assign drift_outside = (freq_drift_q != '0) && (freq_drift_q != '1);
  assign coarse_taken = (step_q == StepFoe) && (phase_q == PhaseWait) && coarse_done_q;

  // Signal presence count
  assign low_beat = beat_q && (power_q < live_set.los_threshold);
  assign signal_count_done = (signal_beats_q >= los_limit_q);
  assign loss_detect = (step_q != StepIdle) && low_beat && signal_count_done;
  assign signal_back = signal_lost_q && beat_q && !low_beat && signal_count_done;

  // Pilot error rate
  logic window_off;
  logic window_end;
  logic rate_lost;
  logic lock_lost;

  assign window_off = (step_q != StepTrack) || (live_set.lol_window == '0);
  assign window_end = (window_pilots_q >= WindowWidth'(live_set.lol_window));
  assign rate_lost  = window_end && (window_errors_q > WindowWidth'(live_set.lol_errors));
  assign lock_lost  = (step_q == StepTrack) && (!fsync_locked_q || rate_lost_q);

  // Next step
  logic go;
  acq_step_t go_step;
  logic go_lost;
  logic phase_go;
  phase_t phase_next;

  always_comb begin
    go = 1'b0;
    go_step = step_q;
    go_lost = 1'b0;
    phase_go = 1'b0;
    phase_next = phase_q;
    event_loss_of_signal = 1'b0;
    event_loss_of_lock = 1'b0;
    event_timeout = 1'b0;
    if (!live_set.seq_enable) begin
      if ((step_q != StepIdle) || signal_lost_q) begin
        go = 1'b1;
        go_step = StepIdle;
      end
    end else if (command_restart) begin
      go = 1'b1;
      go_step = first_step;
    end else if (signal_lost_q) begin
      if (signal_back) begin
        go = 1'b1;
        go_step = first_step;
      end
    end else if (step_q == StepIdle) begin
      go = 1'b1;
      go_step = first_step;
    end else if (loss_detect) begin
      event_loss_of_signal = 1'b1;
      go = 1'b1;
      go_step = StepIdle;
      go_lost = 1'b1;
    end else if (timeout_hit || freq_rejected) begin
      // Go on after a centring timeout, because a new search would start again from bin 0
      event_timeout = 1'b1;
      go = 1'b1;
      go_step = (step_q == StepCentre) ? scan_step : first_step;
    end else if (gearbox_event && ((step_q == StepFrame) || (step_q == StepTrack))) begin
      go = 1'b1;
      go_step = StepFrame;
    end else if (lock_lost) begin
      event_loss_of_lock = 1'b1;
      go = 1'b1;
      go_step = relock_step;
    end else begin
      unique case (step_q)
        StepCentre: begin
          if (phase_q == PhaseHold) begin
            if (settled) begin
              phase_go   = 1'b1;
              phase_next = PhaseRun;
            end
          end else if (centre_done_q && (phase_beats_q >= 16'd2)) begin
            // Skip the previous search's stop flag, which reads for two cycles after a restart
            go = 1'b1;
            go_step = scan_step;
          end
        end
        StepCdScan: begin
          unique case (phase_q)
            PhaseHold: begin
              if (settled && !coef_busy_q) begin
                phase_go   = 1'b1;
                phase_next = PhaseIntegrate;
              end
            end
            PhaseIntegrate: begin
              if (metric_count_q >= live_set.integrate_beats) begin
                phase_go   = 1'b1;
                phase_next = PhaseDecide;
              end
            end
            PhaseDecide: begin
              phase_go   = 1'b1;
              phase_next = PhaseNext;
            end
            default: begin
              if (refine_q && (cd_q >= scan_end_q)) begin
                go = 1'b1;
                go_step = StepClock;
              end else begin
                phase_go   = 1'b1;
                phase_next = PhaseHold;
              end
            end
          endcase
        end
        // Leave on lock alone, because the hold clears any stale lock in chd_tr
        StepClock: begin
          unique case (phase_q)
            PhaseHold: begin
              if (held) begin
                phase_go   = 1'b1;
                phase_next = PhasePreload;
              end
            end
            PhasePreload: begin
              phase_go   = 1'b1;
              phase_next = PhaseRun;
            end
            default: begin
              if (tr_locked_q) begin
                go = 1'b1;
                go_step = StepCma;
              end
            end
          endcase
        end
        StepCma: begin
          if (phase_q == PhaseHold) begin
            if (settled) begin
              phase_go   = 1'b1;
              phase_next = PhaseRun;
            end
          end else if (cma_run_done) begin
            go = 1'b1;
            go_step = StepFoe;
          end
        end
        StepFoe: begin
          unique case (phase_q)
            PhaseHold: begin
              if (settled) begin
                phase_go   = 1'b1;
                phase_next = PhaseLoad;
              end
            end
            // Pulse the load once, because chd_foe restarts its window on every load
            PhaseLoad: begin
              phase_go   = 1'b1;
              phase_next = PhaseWait;
            end
            PhaseWait: begin
              if (coarse_done_q) begin
                phase_go   = 1'b1;
                phase_next = PhaseRun;
              end
            end
            default: begin
              if (settled) begin
                go = 1'b1;
                go_step = StepFrame;
              end
            end
          endcase
        end
        StepFrame: begin
          if (phase_q == PhaseHold) begin
            if (settled) begin
              phase_go   = 1'b1;
              phase_next = PhaseRun;
            end
          end else if (settled && fsync_locked_q) begin
            go = 1'b1;
            go_step = StepTrack;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_reached_q <= 1'b0;
      rate_lost_q <= 1'b0;
      drift_reached_q <= 1'b0;
    end else begin
      timeout_reached_q <= !go && !ctl_dp_reset && in_acquisition && (step_timeout != '0)
          && (step_beats_q >= step_timeout);
      rate_lost_q <= !go && !ctl_dp_reset && !window_off && rate_lost;
      drift_reached_q <= !go && !ctl_dp_reset && guard_armed_q && drift_outside;
    end
  end

  // CD scan arithmetic
  cd_t  cd_step;
  cd_t  refine_start;
  cd_t  refine_end;
  logic better;

  assign cd_step = refine_q ? cd_t'(CdStepFine) : cd_t'(CdStepCoarse);
  assign refine_start = (best_cd_q < cd_t'(CdRefineSpan - CdLimitPsNm))
      ? cd_t'(-CdLimitPsNm) : best_cd_q - cd_t'(CdRefineSpan);
  assign refine_end = (best_cd_q > cd_t'(CdLimitPsNm - CdRefineSpan))
      ? cd_t'(CdLimitPsNm) : best_cd_q + cd_t'(CdRefineSpan);
  assign better = first_point_q || (metric_sum_q > best_sum_q);

  // State update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= StepIdle;
      phase_q <= PhaseHold;
      signal_lost_q <= 1'b0;
      centre_timeout_q <= 1'b0;
      step_beats_q <= '0;
      phase_beats_q <= '0;
      signal_beats_q <= '0;
      step_record_q <= '0;
      acq_beats_q <= '0;
      cma_run_q <= '0;
      coarse_freq_q <= '0;
      guard_armed_q <= 1'b0;
      freq_drift_q <= '0;
      cd_q <= '0;
      scan_end_q <= '0;
      best_cd_q <= '0;
      refine_q <= 1'b0;
      first_point_q <= 1'b0;
      metric_sum_q <= '0;
      metric_count_q <= '0;
      best_sum_q <= '0;
      window_pilots_q <= '0;
      window_errors_q <= '0;
    end else if (ctl_dp_reset) begin
      step_q <= StepIdle;
      phase_q <= PhaseHold;
      signal_lost_q <= 1'b0;
      step_beats_q <= '0;
      phase_beats_q <= '0;
      signal_beats_q <= '0;
      cma_run_q <= '0;
      guard_armed_q <= 1'b0;
      freq_drift_q <= '0;
    end else begin
      // Beat counters
      if (beat_q && (step_beats_q != '1)) begin
        step_beats_q <= step_beats_q + 1'b1;
      end
      if (phase_beat && (phase_beats_q != '1)) begin
        phase_beats_q <= phase_beats_q + 1'b1;
      end
      if (beat_q && (step_q != StepIdle) && (step_q != StepTrack) && (acq_beats_q != '1)) begin
        acq_beats_q <= acq_beats_q + 1'b1;
      end
      for (int step = 0; step < StepCount; step++) begin
        if (beat_q && (step_q == acq_step_t'(step + 1)) && (step_record_q[step] != '1)) begin
          step_record_q[step] <= step_record_q[step] + 1'b1;
        end
      end
      if (beat_q) begin
        if (low_beat == signal_lost_q) begin
          signal_beats_q <= '0;
        end else if (signal_beats_q != '1) begin
          signal_beats_q <= signal_beats_q + 1'b1;
        end
      end

      // Converged run
      if (cma_counting) begin
        if (!cma_converged) begin
          cma_run_q <= '0;
        end else if (!cma_run_done) begin
          cma_run_q <= cma_run_q + 1'b1;
        end
      end

      // Take the coarse estimate and follow the fine loop from it
      if (coarse_taken) begin
        coarse_freq_q <= nco_freq_q;
        guard_armed_q <= 1'b1;
      end

      // Hold the drift at zero while unarmed, so the first armed cycle sees no stale estimate
      freq_drift_q <= guard_armed_q ? freq_drift[FreqWidth:PullInLog2] : '0;

      // Metric integration
      if ((step_q == StepCdScan) && (phase_q == PhaseIntegrate) && metric_valid_q
          && (metric_count_q < live_set.integrate_beats)) begin
        metric_sum_q   <= metric_sum_q + 32'(metric_q);
        metric_count_q <= metric_count_q + 1'b1;
      end
      if ((step_q == StepCdScan) && (phase_q == PhaseDecide) && better) begin
        best_sum_q <= metric_sum_q;
        best_cd_q <= cd_q;
        first_point_q <= 1'b0;
      end

      // Pilot window counts
      if (window_off) begin
        window_pilots_q <= '0;
        window_errors_q <= '0;
      end else if (window_end) begin
        window_pilots_q <= WindowWidth'(pilot_increment_q);
        window_errors_q <= WindowWidth'(pilot_error_increment_q);
      end else begin
        window_pilots_q <= window_pilots_q + WindowWidth'(pilot_increment_q);
        window_errors_q <= window_errors_q + WindowWidth'(pilot_error_increment_q);
      end

      if (phase_go) begin
        phase_q <= phase_next;
        phase_beats_q <= '0;
        if (phase_next == PhaseIntegrate) begin
          metric_sum_q   <= '0;
          metric_count_q <= '0;
        end
        if ((step_q == StepCdScan) && (phase_next == PhaseHold)) begin
          if (!refine_q && (cd_q >= scan_end_q)) begin
            refine_q <= 1'b1;
            first_point_q <= 1'b1;
            cd_q <= refine_start;
            scan_end_q <= refine_end;
          end else begin
            cd_q <= cd_q + cd_step;
          end
        end
      end

      if (go) begin
        step_q <= go_step;
        phase_q <= PhaseHold;
        phase_beats_q <= '0;
        step_beats_q <= '0;
        cma_run_q <= '0;

        // Keep the guard from the FOE step into the frame step only
        if (!((step_q == StepFoe) && (go_step == StepFrame))) begin
          guard_armed_q <= 1'b0;
          freq_drift_q <= '0;
        end
        signal_lost_q <= go_lost;
        signal_beats_q <= '0;
        for (int step = 0; step < StepCount; step++) begin
          if (go_step == acq_step_t'(step + 1)) step_record_q[step] <= '0;
        end
        if ((step_q == StepIdle) || (step_q == StepTrack) || command_restart
            || (event_timeout && (step_q != StepCentre))) begin
          acq_beats_q <= '0;
        end
        if (go_step == StepCentre) begin
          centre_timeout_q <= 1'b0;
        end else if (event_timeout && (step_q == StepCentre)) begin
          centre_timeout_q <= 1'b1;
        end
        if (go_step == StepCdScan) begin
          cd_q <= cd_t'(-CdLimitPsNm);
          scan_end_q <= cd_t'(CdLimitPsNm);
          refine_q <= 1'b0;
          first_point_q <= 1'b1;
        end
        if ((step_q == StepCdScan) && (go_step == StepClock)) begin
          cd_q <= best_cd_q;
        end
      end
    end
  end

  // Live controls
  logic step_after_clock;
  logic step_after_cma;
  logic step_after_foe;

  assign step_after_clock = (step_q >= StepCma) && (step_q <= StepTrack);
  assign step_after_cma   = (step_q >= StepFoe) && (step_q <= StepTrack);
  assign step_after_foe   = (step_q >= StepFrame) && (step_q <= StepTrack);

  always_comb begin
    seq_outputs.tr_loop_enable = step_after_clock
        || ((step_q == StepClock) && (phase_q == PhaseRun));
    seq_outputs.tr_loop_reset = !step_after_clock
        && !((step_q == StepClock) && (phase_q != PhaseHold));
    seq_outputs.tr_rate_preload = (step_q == StepClock) && (phase_q == PhasePreload);
    seq_outputs.mimo_tap_reset = !step_after_cma && !((step_q == StepCma) && (phase_q == PhaseRun));
    seq_outputs.mimo_update_enable = !seq_outputs.mimo_tap_reset;
    seq_outputs.mimo_rde_enable = step_after_cma && (mimo_mode == Mode16qam) && live_set.rde_enable;
    seq_outputs.foe_coarse_load = (step_q == StepFoe) && (phase_q == PhaseLoad);
    seq_outputs.foe_fine_enable = step_after_foe || ((step_q == StepFoe) && (phase_q == PhaseRun));
    seq_outputs.foe_loop_reset = !step_after_foe
        && !((step_q == StepFoe) && (phase_q != PhaseHold));
    seq_outputs.cpr_loop_reset = !seq_outputs.foe_fine_enable;
    seq_outputs.fsync_search_restart = !(step_q == StepTrack)
        && !((step_q == StepFrame) && (phase_q == PhaseRun));
    seq_outputs.llr_frame_locked = (step_q == StepTrack);
    seq_outputs.cdc_centre_search = (step_q == StepCentre) && (phase_q == PhaseRun);
    seq_outputs.cdc_centre_track = step_after_foe && centre_enable;
  end

  // Clear the ring estimate outside tracking, on a faded beat and on overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_clear <= 1'b1;
    end else if (ctl_dp_reset) begin
      ring_clear <= 1'b1;
    end else begin
      ring_clear <= (step_q != StepTrack) || low_beat || gearbox_event;
    end
  end

  assign seq_cd = live_set.cd_fixed ? live_set.cd_fixed_value : cd_q;
  assign frame_locked = seq_outputs.llr_frame_locked;

  assign seq_report.step = step_q;
  assign seq_report.signal_lost = signal_lost_q;
  assign seq_report.frame_locked = seq_outputs.llr_frame_locked;
  assign seq_report.centre_timeout = centre_timeout_q;
  assign seq_report.outputs = seq_outputs;
  assign seq_report.cd = seq_cd;
  assign seq_report.step_beats = step_record_q;
  assign seq_report.acq_beats = acq_beats_q;

endmodule
