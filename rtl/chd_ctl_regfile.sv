// Control register file

module chd_ctl_regfile
  import chd_pkg::*;
  import chd_ctl_pkg::*;
  import chd_ctl_reg_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic        reg_write_valid,
    input  logic [15:2] reg_write_address,
    input  logic [31:0] reg_write_data,
    input  logic [ 3:0] reg_write_strobe,
    output logic        reg_write_error,
    input  logic [15:2] reg_read_address,
    output logic [31:0] reg_read_data,
    output logic        reg_read_error,

    // Register sets and commands
    output cfg_set_t    shadow_set,
    output live_set_t   live_set,
    output logic        command_commit,
    output logic        restart_q,
    output logic        counter_clear_q,
    output logic        capture_start_q,
    output irq_vector_t irq_clear,

    // Status
    input logic          commit_busy,
    input logic          commit_waiting,
    input irq_vector_t   irq_status,
    input seq_report_t   seq_report,
    input fe_status_t    fe_ctl_status,
    input cdc_status_t   cdc_ctl_status,
    input tr_status_t    tr_ctl_status,
    input mimo_status_t  mimo_ctl_status,
    input foe_status_t   foe_ctl_status,
    input cpr_status_t   cpr_ctl_status,
    input fsync_status_t fsync_ctl_status,
    input llr_status_t   llr_ctl_status,
    input mon_status_t   mon_ctl_status
);

  localparam logic [31:0] BlockId = 32'h4348_4453;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;
  localparam logic [15:0] SkewFirst = AddrFeSkewTap;
  localparam logic [15:0] SkewLast = AddrFeSkewTap + 16'h007C;

  cfg_set_t shadow_q;
  live_set_t live_q;

  logic [31:0] write_mask;
  logic [31:0] write_old;
  logic [31:0] write_value;
  logic write_allowed;
  logic write_refused;
  logic signed [15:0] write_cd;
  logic [4:0] skew_write_offset;
  logic [4:0] skew_read_offset;
  logic [1:0] skew_write_lane;
  logic [2:0] skew_write_tap;
  logic [1:0] skew_read_lane;
  logic [2:0] skew_read_tap;
  logic skew_write_hit;
  logic skew_read_hit;

  assign shadow_set = shadow_q;
  assign live_set   = live_q;

  // Expand byte strobes
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{reg_write_strobe[byte_index]}};
    end
  end

  // Skew tap array decode
  assign skew_write_offset = reg_write_address[6:2] - SkewFirst[6:2];
  assign skew_write_hit = (reg_write_address[15:2] >= SkewFirst[15:2])
      && (reg_write_address[15:2] <= SkewLast[15:2]);
  assign skew_write_lane = skew_write_offset[4:3];
  assign skew_write_tap = skew_write_offset[2:0];
  assign skew_read_offset = reg_read_address[6:2] - SkewFirst[6:2];
  assign skew_read_hit = (reg_read_address[15:2] >= SkewFirst[15:2])
      && (reg_read_address[15:2] <= SkewLast[15:2]);
  assign skew_read_lane = skew_read_offset[4:3];
  assign skew_read_tap = skew_read_offset[2:0];

  // Current value of the written register
  always_comb begin
    write_old = '0;
    write_allowed = 1'b1;
    if (skew_write_hit) begin
      write_old = {22'd0, shadow_q.fe.skew_tap[skew_write_lane][skew_write_tap]};
    end else begin
      unique case (reg_write_address[15:2])
        AddrControl[15:2]: write_old = {31'd0, live_q.soft_reset};
        AddrMode[15:2]: write_old = {30'd0, shadow_q.fsync.diff_decode, shadow_q.mimo.mode};
        AddrCommand[15:2]: write_old = '0;
        AddrCdFixed[15:2]: write_old = {16'd0, live_q.cd_fixed_value};
        AddrSeqControl[15:2]:
        write_old = {25'd0, live_q.relock_step, 2'd0, live_q.cd_fixed, live_q.seq_enable};
        AddrIrqStatus[15:2]: write_old = '0;
        AddrIrqEnable[15:2]: write_old = 32'(live_q.irq_enable);
        AddrCommitHold[15:2]: write_old = {24'd0, live_q.commit_hold};
        AddrTimeoutCdScan[15:2]: write_old = live_q.timeout[0];
        AddrTimeoutClock[15:2]: write_old = live_q.timeout[1];
        AddrTimeoutCma[15:2]: write_old = live_q.timeout[2];
        AddrTimeoutFoe[15:2]: write_old = live_q.timeout[3];
        AddrTimeoutFrame[15:2]: write_old = live_q.timeout[4];
        AddrSettleBeats[15:2]: write_old = {16'd0, live_q.settle_beats};
        AddrIntegrateBeats[15:2]: write_old = {16'd0, live_q.integrate_beats};
        AddrCmaThreshold[15:2]: write_old = {live_q.cma_threshold_16qam, live_q.cma_threshold};
        AddrClockHold[15:2]: write_old = {16'd0, live_q.clock_hold};
        AddrLosThreshold[15:2]: write_old = {8'd0, live_q.los_threshold};
        AddrLosBeats[15:2]: write_old = {16'd0, live_q.los_beats};
        AddrLolWindow[15:2]: write_old = {16'd0, live_q.lol_window};
        AddrLolErrors[15:2]: write_old = {16'd0, live_q.lol_errors};
        AddrFeControl[15:2]:
        write_old = {
          23'd0, shadow_q.fe.gsop_enable, shadow_q.fe.dc_leak_shift, 3'd0, shadow_q.fe.dc_enable
        };
        AddrFeGainXi[15:2]: write_old = {22'd0, shadow_q.fe.gain[LaneXi]};
        AddrFeGainXq[15:2]: write_old = {22'd0, shadow_q.fe.gain[LaneXq]};
        AddrFeGainYi[15:2]: write_old = {22'd0, shadow_q.fe.gain[LaneYi]};
        AddrFeGainYq[15:2]: write_old = {22'd0, shadow_q.fe.gain[LaneYq]};
        AddrCdcControl[15:2]: write_old = {31'd0, shadow_q.cdc.centre_enable};
        AddrCdcSampleRate[15:2]: write_old = {14'd0, shadow_q.cdc.sample_rate_mhz};
        AddrCdcWavelength[15:2]: write_old = {16'd0, shadow_q.cdc.wavelength_pm};
        AddrTrLoop[15:2]:
        write_old = {20'd0, shadow_q.tr.metric_shift, shadow_q.tr.ki_shift, shadow_q.tr.kp_shift};
        AddrMimoControl[15:2]:
        write_old = {
          15'd0,
          shadow_q.mimo.reseed_enable,
          3'd0,
          shadow_q.mimo.singularity_window_log2,
          shadow_q.mimo.mu_rde_shift,
          shadow_q.mimo.mu_cma_shift
        };
        AddrMimoSingularity[15:2]: write_old = {24'd0, shadow_q.mimo.singularity_threshold};
        AddrMimoTapSelect[15:2]: write_old = {20'd0, live_q.tap_index, 6'd0, live_q.tap_filter};
        AddrFoeControl[15:2]:
        write_old = {
          20'd0, shadow_q.foe.coarse_beats_log2, shadow_q.foe.ki_shift, shadow_q.foe.kp_shift
        };
        AddrFsyncControl[15:2]:
        write_old = {20'd0, shadow_q.fsync.missing_limit, 2'd0, shadow_q.fsync.detect_threshold};
        AddrMonCapture[15:2]:
        write_old = {17'd0, live_q.mon.capture_beats, 5'd0, live_q.mon.capture_tap};
        AddrMonCaptureAddress[15:2]: write_old = live_q.mon.capture_address;
        AddrMonHistControl[15:2]:
        write_old = {
          26'd0, live_q.mon.hist_source, 2'd0, live_q.mon.hist_freeze, live_q.mon.hist_enable
        };
        AddrMonCommand[15:2]: write_old = '0;
        default: write_allowed = 1'b0;
      endcase
    end
  end

  assign write_value = (write_old & ~write_mask) | (reg_write_data & write_mask);
  assign write_cd = write_value[15:0];

  // Refused values
  always_comb begin
    write_refused = 1'b0;
    unique case (reg_write_address[15:2])
      AddrCdFixed[15:2]: write_refused = (write_cd > 16'sd2600) || (write_cd < -16'sd2600);
      AddrSeqControl[15:2]:
      write_refused = (write_value[6:4] < 3'(StepCdScan)) || (write_value[6:4] > 3'(StepFrame));
      AddrIntegrateBeats[15:2]: write_refused = (write_value[15:0] == '0);
      AddrCommitHold[15:2]: write_refused = (write_value[7:0] == '0);
      AddrMonCapture[15:2]:
      write_refused = (write_value[2:0] > 3'(TapCpr)) || (write_value[14:8] == '0)
          || (write_value[14:8] > 7'd64);
      AddrMonHistControl[15:2]: write_refused = (write_value[5:4] > 2'd1);
      default: write_refused = 1'b0;
    endcase
  end

  assign reg_write_error = !write_allowed || write_refused;

  // Command pulses for this write
  logic write_accept;
  logic command_write;
  logic mon_command_write;

  assign write_accept = reg_write_valid && !reg_write_error;
  assign command_write = write_accept && (reg_write_address[15:2] == AddrCommand[15:2]);
  assign mon_command_write = write_accept && (reg_write_address[15:2] == AddrMonCommand[15:2]);
  assign command_commit = command_write && reg_write_strobe[0] && reg_write_data[0];

  always_comb begin
    irq_clear = '0;
    if (write_accept && (reg_write_address[15:2] == AddrIrqStatus[15:2])) begin
      irq_clear = irq_vector_t'(reg_write_data & write_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_q <= 1'b0;
      capture_start_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= command_write && reg_write_strobe[0] && reg_write_data[1];
      counter_clear_q <= command_write && reg_write_strobe[0] && reg_write_data[2];
      capture_start_q <= mon_command_write && reg_write_strobe[0] && reg_write_data[0];
    end
  end

  // Register update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= cfg_reset_value();
      live_q   <= live_reset_value();
    end else if (write_accept) begin
      if (skew_write_hit) begin
        shadow_q.fe.skew_tap[skew_write_lane][skew_write_tap] <= write_value[9:0];
      end else begin
        unique case (reg_write_address[15:2])
          AddrControl[15:2]: live_q.soft_reset <= write_value[0];
          AddrMode[15:2]: begin
            shadow_q.mimo.mode <= mode_t'(write_value[0]);
            shadow_q.foe.mode <= mode_t'(write_value[0]);
            shadow_q.cpr.mode <= mode_t'(write_value[0]);
            shadow_q.fsync.mode <= mode_t'(write_value[0]);
            shadow_q.llr.mode <= mode_t'(write_value[0]);
            shadow_q.fsync.diff_decode <= write_value[1];
            shadow_q.llr.diff_decode <= write_value[1];
          end
          AddrCdFixed[15:2]: live_q.cd_fixed_value <= write_cd;
          AddrSeqControl[15:2]: begin
            live_q.seq_enable <= write_value[0];
            live_q.cd_fixed <= write_value[1];
            live_q.relock_step <= acq_step_t'(write_value[6:4]);
          end
          AddrIrqEnable[15:2]: live_q.irq_enable <= write_value[IrqSources-1:0];
          AddrCommitHold[15:2]: live_q.commit_hold <= write_value[7:0];
          AddrTimeoutCdScan[15:2]: live_q.timeout[0] <= write_value;
          AddrTimeoutClock[15:2]: live_q.timeout[1] <= write_value;
          AddrTimeoutCma[15:2]: live_q.timeout[2] <= write_value;
          AddrTimeoutFoe[15:2]: live_q.timeout[3] <= write_value;
          AddrTimeoutFrame[15:2]: live_q.timeout[4] <= write_value;
          AddrSettleBeats[15:2]: live_q.settle_beats <= write_value[15:0];
          AddrIntegrateBeats[15:2]: live_q.integrate_beats <= write_value[15:0];
          AddrCmaThreshold[15:2]: begin
            live_q.cma_threshold <= write_value[15:0];
            live_q.cma_threshold_16qam <= write_value[31:16];
          end
          AddrClockHold[15:2]: live_q.clock_hold <= write_value[15:0];
          AddrLosThreshold[15:2]: live_q.los_threshold <= write_value[23:0];
          AddrLosBeats[15:2]: live_q.los_beats <= write_value[15:0];
          AddrLolWindow[15:2]: live_q.lol_window <= write_value[15:0];
          AddrLolErrors[15:2]: live_q.lol_errors <= write_value[15:0];
          AddrFeControl[15:2]: begin
            shadow_q.fe.dc_enable <= write_value[0];
            shadow_q.fe.dc_leak_shift <= write_value[7:4];
            shadow_q.fe.gsop_enable <= write_value[8];
          end
          AddrFeGainXi[15:2]: shadow_q.fe.gain[LaneXi] <= write_value[9:0];
          AddrFeGainXq[15:2]: shadow_q.fe.gain[LaneXq] <= write_value[9:0];
          AddrFeGainYi[15:2]: shadow_q.fe.gain[LaneYi] <= write_value[9:0];
          AddrFeGainYq[15:2]: shadow_q.fe.gain[LaneYq] <= write_value[9:0];
          AddrCdcControl[15:2]: shadow_q.cdc.centre_enable <= write_value[0];
          AddrCdcSampleRate[15:2]: shadow_q.cdc.sample_rate_mhz <= write_value[17:0];
          AddrCdcWavelength[15:2]: shadow_q.cdc.wavelength_pm <= write_value[15:0];
          AddrTrLoop[15:2]: begin
            shadow_q.tr.kp_shift <= write_value[3:0];
            shadow_q.tr.ki_shift <= write_value[7:4];
            shadow_q.tr.metric_shift <= write_value[11:8];
          end
          AddrMimoControl[15:2]: begin
            shadow_q.mimo.mu_cma_shift <= write_value[3:0];
            shadow_q.mimo.mu_rde_shift <= write_value[7:4];
            shadow_q.mimo.singularity_window_log2 <= write_value[12:8];
            shadow_q.mimo.reseed_enable <= write_value[16];
          end
          AddrMimoSingularity[15:2]: shadow_q.mimo.singularity_threshold <= write_value[7:0];
          AddrMimoTapSelect[15:2]: begin
            live_q.tap_filter <= write_value[1:0];
            live_q.tap_index  <= write_value[11:8];
          end
          AddrFoeControl[15:2]: begin
            shadow_q.foe.kp_shift <= write_value[3:0];
            shadow_q.foe.ki_shift <= write_value[7:4];
            shadow_q.foe.coarse_beats_log2 <= write_value[11:8];
          end
          AddrFsyncControl[15:2]: begin
            shadow_q.fsync.detect_threshold <= write_value[5:0];
            shadow_q.fsync.missing_limit <= write_value[11:8];
          end
          AddrMonCapture[15:2]: begin
            live_q.mon.capture_tap   <= capture_tap_t'(write_value[2:0]);
            live_q.mon.capture_beats <= write_value[14:8];
          end
          AddrMonCaptureAddress[15:2]: live_q.mon.capture_address <= write_value;
          AddrMonHistControl[15:2]: begin
            live_q.mon.hist_enable <= write_value[0];
            live_q.mon.hist_freeze <= write_value[1];
            live_q.mon.hist_source <= write_value[5:4];
          end
          default: ;
        endcase
      end
    end
  end

  // Read multiplexer
  always_comb begin
    reg_read_data  = '0;
    reg_read_error = 1'b0;
    if (skew_read_hit) begin
      reg_read_data[9:0] = shadow_q.fe.skew_tap[skew_read_lane][skew_read_tap];
    end else begin
      unique case (reg_read_address[15:2])
        AddrId[15:2]: reg_read_data = BlockId;
        AddrVersion[15:2]: reg_read_data = {VersionMajor, VersionMinor, 16'(SymbolsPerBeat)};
        AddrControl[15:2]: reg_read_data = {31'd0, live_q.soft_reset};
        AddrMode[15:2]: reg_read_data = {30'd0, shadow_q.fsync.diff_decode, shadow_q.mimo.mode};
        AddrCommand[15:2]: reg_read_data = '0;
        AddrCdFixed[15:2]: reg_read_data = {16'd0, live_q.cd_fixed_value};
        AddrSeqControl[15:2]:
        reg_read_data = {25'd0, live_q.relock_step, 2'd0, live_q.cd_fixed, live_q.seq_enable};
        AddrStatus[15:2]:
        reg_read_data = {
          25'd0,
          seq_report.step,
          seq_report.signal_lost,
          seq_report.frame_locked,
          commit_waiting,
          commit_busy
        };
        AddrIrqStatus[15:2]: reg_read_data = 32'(irq_status);
        AddrIrqEnable[15:2]: reg_read_data = 32'(live_q.irq_enable);
        AddrCommitHold[15:2]: reg_read_data = {24'd0, live_q.commit_hold};
        AddrSeqOutputs[15:2]: reg_read_data = 32'(seq_report.outputs);
        AddrSeqCd[15:2]: reg_read_data = {16'd0, seq_report.cd};
        AddrTimeoutCdScan[15:2]: reg_read_data = live_q.timeout[0];
        AddrTimeoutClock[15:2]: reg_read_data = live_q.timeout[1];
        AddrTimeoutCma[15:2]: reg_read_data = live_q.timeout[2];
        AddrTimeoutFoe[15:2]: reg_read_data = live_q.timeout[3];
        AddrTimeoutFrame[15:2]: reg_read_data = live_q.timeout[4];
        AddrSettleBeats[15:2]: reg_read_data = {16'd0, live_q.settle_beats};
        AddrIntegrateBeats[15:2]: reg_read_data = {16'd0, live_q.integrate_beats};
        AddrCmaThreshold[15:2]: reg_read_data = {live_q.cma_threshold_16qam, live_q.cma_threshold};
        AddrClockHold[15:2]: reg_read_data = {16'd0, live_q.clock_hold};
        AddrLosThreshold[15:2]: reg_read_data = {8'd0, live_q.los_threshold};
        AddrLosBeats[15:2]: reg_read_data = {16'd0, live_q.los_beats};
        AddrLolWindow[15:2]: reg_read_data = {16'd0, live_q.lol_window};
        AddrLolErrors[15:2]: reg_read_data = {16'd0, live_q.lol_errors};
        AddrStepBeatsCdScan[15:2]: reg_read_data = seq_report.step_beats[0];
        AddrStepBeatsClock[15:2]: reg_read_data = seq_report.step_beats[1];
        AddrStepBeatsCma[15:2]: reg_read_data = seq_report.step_beats[2];
        AddrStepBeatsFoe[15:2]: reg_read_data = seq_report.step_beats[3];
        AddrStepBeatsFrame[15:2]: reg_read_data = seq_report.step_beats[4];
        AddrStepBeatsTrack[15:2]: reg_read_data = seq_report.step_beats[5];
        AddrAcqBeats[15:2]: reg_read_data = seq_report.acq_beats;
        AddrFeControl[15:2]:
        reg_read_data = {
          23'd0, shadow_q.fe.gsop_enable, shadow_q.fe.dc_leak_shift, 3'd0, shadow_q.fe.dc_enable
        };
        AddrFeGainXi[15:2]: reg_read_data = {22'd0, shadow_q.fe.gain[LaneXi]};
        AddrFeGainXq[15:2]: reg_read_data = {22'd0, shadow_q.fe.gain[LaneXq]};
        AddrFeGainYi[15:2]: reg_read_data = {22'd0, shadow_q.fe.gain[LaneYi]};
        AddrFeGainYq[15:2]: reg_read_data = {22'd0, shadow_q.fe.gain[LaneYq]};
        AddrFeClipCountXi[15:2]: reg_read_data = {16'd0, fe_ctl_status.clip_count[LaneXi]};
        AddrFeClipCountXq[15:2]: reg_read_data = {16'd0, fe_ctl_status.clip_count[LaneXq]};
        AddrFeClipCountYi[15:2]: reg_read_data = {16'd0, fe_ctl_status.clip_count[LaneYi]};
        AddrFeClipCountYq[15:2]: reg_read_data = {16'd0, fe_ctl_status.clip_count[LaneYq]};
        AddrFePower[15:2]: reg_read_data = {fe_ctl_status.power_valid, 7'd0, fe_ctl_status.power};
        AddrCdcControl[15:2]: reg_read_data = {31'd0, shadow_q.cdc.centre_enable};
        AddrCdcSampleRate[15:2]: reg_read_data = {14'd0, shadow_q.cdc.sample_rate_mhz};
        AddrCdcWavelength[15:2]: reg_read_data = {16'd0, shadow_q.cdc.wavelength_pm};
        AddrCdcStatus[15:2]:
        reg_read_data = {
          8'd0,
          cdc_ctl_status.fft_saturated,
          3'd0,
          cdc_ctl_status.coef_busy,
          cdc_ctl_status.cd_active
        };
        AddrTrLoop[15:2]:
        reg_read_data = {
          20'd0, shadow_q.tr.metric_shift, shadow_q.tr.ki_shift, shadow_q.tr.kp_shift
        };
        AddrTrMetric[15:2]:
        reg_read_data = {tr_ctl_status.metric_valid, 7'd0, tr_ctl_status.metric};
        AddrTrStatus[15:2]: reg_read_data = {30'd0, tr_ctl_status.overflow, tr_ctl_status.locked};
        AddrTrTau[15:2]: reg_read_data = {20'd0, tr_ctl_status.tau};
        AddrTrRate[15:2]: reg_read_data = {8'd0, tr_ctl_status.rate};
        AddrTrOverflowCount[15:2]: reg_read_data = {16'd0, tr_ctl_status.overflow_count};
        AddrTrSlipCount[15:2]: reg_read_data = {16'd0, tr_ctl_status.slip_count};
        AddrMimoControl[15:2]:
        reg_read_data = {
          15'd0,
          shadow_q.mimo.reseed_enable,
          3'd0,
          shadow_q.mimo.singularity_window_log2,
          shadow_q.mimo.mu_rde_shift,
          shadow_q.mimo.mu_cma_shift
        };
        AddrMimoSingularity[15:2]: reg_read_data = {24'd0, shadow_q.mimo.singularity_threshold};
        AddrMimoTapSelect[15:2]: reg_read_data = {20'd0, live_q.tap_index, 6'd0, live_q.tap_filter};
        AddrMimoTap[15:2]:
        reg_read_data = {4'd0, mimo_ctl_status.tap.im, 4'd0, mimo_ctl_status.tap.re};
        AddrMimoErrorPower[15:2]: reg_read_data = {16'd0, mimo_ctl_status.error_power};
        AddrMimoSingularityCount[15:2]: reg_read_data = {16'd0, mimo_ctl_status.singularity_count};
        AddrFoeControl[15:2]:
        reg_read_data = {
          20'd0, shadow_q.foe.coarse_beats_log2, shadow_q.foe.ki_shift, shadow_q.foe.kp_shift
        };
        AddrFoeNcoFreq[15:2]: reg_read_data = {8'd0, foe_ctl_status.nco_freq};
        AddrFoeStatus[15:2]: reg_read_data = {31'd0, foe_ctl_status.coarse_done};
        AddrCprPhaseSlope[15:2]: reg_read_data = {16'd0, cpr_ctl_status.phase_slope};
        AddrFsyncControl[15:2]:
        reg_read_data = {
          20'd0, shadow_q.fsync.missing_limit, 2'd0, shadow_q.fsync.detect_threshold
        };
        AddrFsyncStatus[15:2]:
        reg_read_data = {
          22'd0,
          fsync_ctl_status.sf_tag_valid,
          fsync_ctl_status.singularity,
          fsync_ctl_status.quadrant_y,
          fsync_ctl_status.quadrant_x,
          1'b0,
          fsync_ctl_status.swapped,
          fsync_ctl_status.word_found,
          fsync_ctl_status.locked
        };
        AddrFsyncSlipCount[15:2]: reg_read_data = {16'd0, fsync_ctl_status.slip_count};
        AddrFsyncPilotErrorCount[15:2]: reg_read_data = {16'd0, fsync_ctl_status.pilot_error_count};
        AddrFsyncPilotCount[15:2]: reg_read_data = {16'd0, fsync_ctl_status.pilot_count};
        AddrFsyncSfTag[15:2]:
        reg_read_data = {fsync_ctl_status.sf_out_beat, fsync_ctl_status.sf_in_beat};
        AddrLlrNoise[15:2]:
        reg_read_data = {15'd0, llr_ctl_status.noise_valid, llr_ctl_status.noise_variance};
        AddrMonCapture[15:2]:
        reg_read_data = {17'd0, live_q.mon.capture_beats, 5'd0, live_q.mon.capture_tap};
        AddrMonCaptureAddress[15:2]: reg_read_data = live_q.mon.capture_address;
        AddrMonHistControl[15:2]:
        reg_read_data = {
          26'd0, live_q.mon.hist_source, 2'd0, live_q.mon.hist_freeze, live_q.mon.hist_enable
        };
        AddrMonCommand[15:2]: reg_read_data = '0;
        AddrMonStatus[15:2]:
        reg_read_data = {
          29'd0,
          mon_ctl_status.capture_error,
          mon_ctl_status.capture_done,
          mon_ctl_status.capture_busy
        };
        AddrMonSnr[15:2]: reg_read_data = {16'd0, mon_ctl_status.snr_db_q8};
        AddrMonPilotBitErrors[15:2]: reg_read_data = {16'd0, mon_ctl_status.pilot_bit_errors};
        default: reg_read_error = 1'b1;
      endcase
    end
  end

endmodule
