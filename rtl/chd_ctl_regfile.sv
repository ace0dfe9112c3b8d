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

    // Slave addresses
    input logic        aw_take,
    input logic [15:2] aw_address,
    input logic        ar_take,
    input logic [15:2] ar_address,

    // Register access
    input  logic        reg_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:2] reg_write_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] reg_write_data,
    input  logic [ 3:0] reg_write_strobe,
    output logic        reg_write_error,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:2] reg_read_address,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // Unit status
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
    // The per-step pilot increments serve the sequencer alone
    /* verilator lint_off UNUSEDSIGNAL */
    input fsync_status_t fsync_ctl_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input llr_status_t   llr_ctl_status,
    /* verilator lint_off UNUSEDSIGNAL */
    // The register shows the offset as chd_mimo holds it
    input llr_ring_t     llr_ctl_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    input mon_status_t   mon_ctl_status
);

  localparam logic [31:0] BlockId = 32'h4348_4453;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;
  localparam logic [15:0] SkewFirst = AddrFeSkewTap;
  localparam logic [15:0] SkewLast = AddrFeSkewTap + 16'h007C;

  typedef logic [RegCount-1:0] reg_select_t;

  function automatic reg_select_t decode(input logic [15:2] address);
    reg_select_t select;
    for (int index = 0; index < RegCount; index++) begin
      select[index] = (address == RegAddresses[index][15:2]);
    end
    select[SelFeSkewTap] = (address >= SkewFirst[15:2]) && (address <= SkewLast[15:2]);
    return select;
  endfunction

  cfg_set_t  shadow_q;
  live_set_t live_q;

  assign shadow_set = shadow_q;
  assign live_set   = live_q;

  // Decode addresses a cycle early
  reg_select_t write_select_q;
  reg_select_t read_select_q;
  logic write_allowed_q;
  logic read_mapped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select_q  <= '0;
      write_allowed_q <= 1'b0;
      read_select_q   <= '0;
      read_mapped_q   <= 1'b0;
    end else begin
      if (aw_take) begin
        write_select_q  <= decode(aw_address);
        write_allowed_q <= |(decode(aw_address) & RegWritable);
      end
      if (ar_take) begin
        read_select_q <= decode(ar_address);
        read_mapped_q <= |decode(ar_address);
      end
    end
  end

  // Skew tap of each access
  logic [4:0] skew_write_offset;
  logic [4:0] skew_read_offset;
  logic [1:0] skew_write_lane;
  logic [2:0] skew_write_tap;
  logic [1:0] skew_read_lane;
  logic [2:0] skew_read_tap;

  assign skew_write_offset = reg_write_address[6:2] - SkewFirst[6:2];
  assign skew_write_lane = skew_write_offset[4:3];
  assign skew_write_tap = skew_write_offset[2:0];
  assign skew_read_offset = reg_read_address[6:2] - SkewFirst[6:2];
  assign skew_read_lane = skew_read_offset[4:3];
  assign skew_read_tap = skew_read_offset[2:0];

  // Register words
  logic [RegCount-1:0][31:0] reg_word;

  always_comb begin
    reg_word = '0;
    reg_word[SelFeSkewTap] = {22'd0, shadow_q.fe.skew_tap[skew_read_lane][skew_read_tap]};
    reg_word[SelId] = BlockId;
    reg_word[SelVersion] = {VersionMajor, VersionMinor, 16'(SymbolsPerBeat)};
    reg_word[SelControl] = {31'd0, live_q.soft_reset};
    reg_word[SelMode] = {30'd0, shadow_q.fsync.diff_decode, shadow_q.mimo.mode};
    reg_word[SelCommand] = '0;
    reg_word[SelCdFixed] = {16'd0, live_q.cd_fixed_value};
    reg_word[SelSeqControl] = {
      23'd0, live_q.rde_enable, 1'b0, live_q.relock_step, 2'd0, live_q.cd_fixed, live_q.seq_enable
    };
    reg_word[SelStatus] = {
      24'd0,
      seq_report.centre_timeout,
      seq_report.step,
      seq_report.signal_lost,
      seq_report.frame_locked,
      commit_waiting,
      commit_busy
    };
    reg_word[SelIrqStatus] = 32'(irq_status);
    reg_word[SelIrqEnable] = 32'(live_q.irq_enable);
    reg_word[SelCommitHold] = {24'd0, live_q.commit_hold};
    reg_word[SelSeqOutputs] = 32'(seq_report.outputs);
    reg_word[SelSeqCd] = {16'd0, seq_report.cd};
    reg_word[SelTimeoutCdScan] = live_q.timeout[0];
    reg_word[SelTimeoutClock] = live_q.timeout[1];
    reg_word[SelTimeoutCma] = live_q.timeout[2];
    reg_word[SelTimeoutFoe] = live_q.timeout[3];
    reg_word[SelTimeoutFrame] = live_q.timeout[4];
    reg_word[SelTimeoutCentre] = live_q.timeout[TimeoutCentre];
    reg_word[SelSettleBeats] = {16'd0, live_q.settle_beats};
    reg_word[SelIntegrateBeats] = {16'd0, live_q.integrate_beats};
    reg_word[SelCmaThreshold] = {live_q.cma_threshold_16qam, live_q.cma_threshold};
    reg_word[SelClockHold] = {16'd0, live_q.clock_hold};
    reg_word[SelLosThreshold] = {8'd0, live_q.los_threshold};
    reg_word[SelLosBeats] = {16'd0, live_q.los_beats};
    reg_word[SelLolWindow] = {16'd0, live_q.lol_window};
    reg_word[SelLolErrors] = {16'd0, live_q.lol_errors};
    reg_word[SelStepBeatsCdScan] = seq_report.step_beats[0];
    reg_word[SelStepBeatsClock] = seq_report.step_beats[1];
    reg_word[SelStepBeatsCma] = seq_report.step_beats[2];
    reg_word[SelStepBeatsFoe] = seq_report.step_beats[3];
    reg_word[SelStepBeatsFrame] = seq_report.step_beats[4];
    reg_word[SelStepBeatsTrack] = seq_report.step_beats[5];
    reg_word[SelStepBeatsCentre] = seq_report.step_beats[6];
    reg_word[SelAcqBeats] = seq_report.acq_beats;
    reg_word[SelFeControl] = {
      23'd0, shadow_q.fe.gsop_enable, shadow_q.fe.dc_leak_shift, 3'd0, shadow_q.fe.dc_enable
    };
    reg_word[SelFeGainXi] = {22'd0, shadow_q.fe.gain[LaneXi]};
    reg_word[SelFeGainXq] = {22'd0, shadow_q.fe.gain[LaneXq]};
    reg_word[SelFeGainYi] = {22'd0, shadow_q.fe.gain[LaneYi]};
    reg_word[SelFeGainYq] = {22'd0, shadow_q.fe.gain[LaneYq]};
    reg_word[SelFeClipCountXi] = {16'd0, fe_ctl_status.clip_count[LaneXi]};
    reg_word[SelFeClipCountXq] = {16'd0, fe_ctl_status.clip_count[LaneXq]};
    reg_word[SelFeClipCountYi] = {16'd0, fe_ctl_status.clip_count[LaneYi]};
    reg_word[SelFeClipCountYq] = {16'd0, fe_ctl_status.clip_count[LaneYq]};
    reg_word[SelFePower] = {fe_ctl_status.power_valid, 7'd0, fe_ctl_status.power};
    reg_word[SelCdcControl] = {
      25'd0, shadow_q.cdc.centre_blocks_log2, 3'd0, shadow_q.cdc.centre_enable
    };
    reg_word[SelCdcSampleRate] = {14'd0, shadow_q.cdc.sample_rate_mhz};
    reg_word[SelCdcWavelength] = {16'd0, shadow_q.cdc.wavelength_pm};
    reg_word[SelCdcStatus] = {
      8'd0, cdc_ctl_status.fft_saturated, 3'd0, cdc_ctl_status.coef_busy, cdc_ctl_status.cd_active
    };
    reg_word[SelCdcCentre] = {23'd0, cdc_ctl_status.centre_done, cdc_ctl_status.centre};
    reg_word[SelTrLoop] = {
      20'd0, shadow_q.tr.metric_shift, shadow_q.tr.ki_shift, shadow_q.tr.kp_shift
    };
    reg_word[SelTrMetric] = {tr_ctl_status.metric_valid, 7'd0, tr_ctl_status.metric};
    reg_word[SelTrStatus] = {30'd0, tr_ctl_status.overflow, tr_ctl_status.locked};
    reg_word[SelTrTau] = {20'd0, tr_ctl_status.tau};
    reg_word[SelTrRate] = {8'd0, tr_ctl_status.rate};
    reg_word[SelTrOverflowCount] = {16'd0, tr_ctl_status.overflow_count};
    reg_word[SelTrSlipCount] = {16'd0, tr_ctl_status.slip_count};
    reg_word[SelMimoControl] = {
      8'd0,
      shadow_q.mimo.mu_qam_shift,
      2'd0,
      shadow_q.mimo.recentre_enable,
      shadow_q.mimo.reseed_enable,
      3'd0,
      shadow_q.mimo.singularity_window_log2,
      shadow_q.mimo.mu_rde_shift,
      shadow_q.mimo.mu_cma_shift
    };
    reg_word[SelMimoSingularity] = {24'd0, shadow_q.mimo.singularity_threshold};
    reg_word[SelMimoTapSelect] = {20'd0, live_q.tap_index, 6'd0, live_q.tap_filter};
    reg_word[SelMimoTap] = {4'd0, mimo_ctl_status.tap.im, 4'd0, mimo_ctl_status.tap.re};
    reg_word[SelMimoErrorPower] = {mimo_ctl_status.error_power[1], mimo_ctl_status.error_power[0]};
    reg_word[SelMimoSingularityCount] = {16'd0, mimo_ctl_status.singularity_count};
    reg_word[SelMimoRde] = {
      7'd0,
      mimo_ctl_status.ring_offset,
      5'd0,
      mimo_ctl_status.ring_valid,
      mimo_ctl_status.rde[PolY],
      mimo_ctl_status.rde[PolX]
    };
    reg_word[SelMimoRecentre] = {
      8'd0,
      mimo_ctl_status.recentre_count,
      mimo_ctl_status.recentre_shift[PolY],
      mimo_ctl_status.recentre_shift[PolX]
    };
    reg_word[SelFoeControl] = {
      20'd0, shadow_q.foe.coarse_beats_log2, shadow_q.foe.ki_shift, shadow_q.foe.kp_shift
    };
    reg_word[SelFoeNcoFreq] = {8'd0, foe_ctl_status.nco_freq};
    reg_word[SelFoeStatus] = {31'd0, foe_ctl_status.coarse_done};
    reg_word[SelCprPhaseSlope] = {16'd0, cpr_ctl_status.phase_slope};
    reg_word[SelFsyncControl] = {
      20'd0, shadow_q.fsync.missing_limit, 2'd0, shadow_q.fsync.detect_threshold
    };
    reg_word[SelFsyncStatus] = {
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
    reg_word[SelFsyncSlipCount] = {16'd0, fsync_ctl_status.slip_count};
    reg_word[SelFsyncPilotErrorCount] = {16'd0, fsync_ctl_status.pilot_error_count};
    reg_word[SelFsyncPilotCount] = {16'd0, fsync_ctl_status.pilot_count};
    reg_word[SelFsyncSfTag] = {fsync_ctl_status.sf_out_beat, fsync_ctl_status.sf_in_beat};
    reg_word[SelLlrNoise] = {
      14'd0, llr_ctl_ring.valid, llr_ctl_status.noise_valid, llr_ctl_status.noise_variance
    };
    reg_word[SelMonCapture] = {17'd0, live_q.mon.capture_beats, 5'd0, live_q.mon.capture_tap};
    reg_word[SelMonCaptureAddress] = live_q.mon.capture_address;
    reg_word[SelMonHistControl] = {
      26'd0, live_q.mon.hist_source, 2'd0, live_q.mon.hist_freeze, live_q.mon.hist_enable
    };
    reg_word[SelMonCommand] = '0;
    reg_word[SelMonStatus] = {
      29'd0, mon_ctl_status.capture_error, mon_ctl_status.capture_done, mon_ctl_status.capture_busy
    };
    reg_word[SelMonSnr] = {16'd0, mon_ctl_status.snr_db_q8};
    reg_word[SelMonInputSnr] = {16'd0, mon_ctl_status.input_snr_db_q8};
    reg_word[SelMonPilotBitErrors] = {16'd0, mon_ctl_status.pilot_bit_errors};
  end

  // Read multiplexer
  always_comb begin
    reg_read_data = '0;
    for (int index = 0; index < RegCount; index++) begin
      if (read_select_q[index]) reg_read_data |= reg_word[index];
    end
  end

  assign reg_read_error = !read_mapped_q;

  // Merge strobed bytes
  logic [31:0] write_mask;
  logic [RegCount-1:0][31:0] write_value;

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{reg_write_strobe[byte_index]}};
    end
    for (int index = 0; index < RegCount; index++) begin
      write_value[index] = (reg_word[index] & ~write_mask) | (reg_write_data & write_mask);
    end
    write_value[SelFeSkewTap] = (
        {22'd0, shadow_q.fe.skew_tap[skew_write_lane][skew_write_tap]} & ~write_mask
        ) | (reg_write_data & write_mask);
  end

  // Refusal checks
  cd_t write_cd;
  logic [2:0] write_relock_step;
  logic [2:0] write_capture_tap;
  logic [6:0] write_capture_beats;
  logic [RegCount-1:0] refused;

  assign write_cd = write_value[SelCdFixed][15:0];
  assign write_relock_step = write_value[SelSeqControl][6:4];
  assign write_capture_tap = write_value[SelMonCapture][2:0];
  assign write_capture_beats = write_value[SelMonCapture][14:8];

  always_comb begin
    refused = '0;
    refused[SelCdFixed] = (write_cd > cd_t'(CdLimitPsNm)) || (write_cd < cd_t'(-CdLimitPsNm));
    refused[SelSeqControl] = (write_relock_step < 3'(StepCdScan))
        || (write_relock_step > 3'(StepFrame));
    refused[SelIntegrateBeats] = (write_value[SelIntegrateBeats][15:0] == '0);
    refused[SelCommitHold] = (write_value[SelCommitHold][7:0] == '0);
    refused[SelMonCapture] = (write_capture_tap > 3'(TapCpr)) || (write_capture_beats == '0)
        || (write_capture_beats > 7'd64);
    refused[SelMonHistControl] = (write_value[SelMonHistControl][5:4] > 2'd1);
  end

  assign reg_write_error = !write_allowed_q || |(write_select_q & refused);

  // Command pulses for this write
  logic write_accept;
  reg_select_t write_enable;

  assign write_accept   = reg_write_valid && !reg_write_error;
  assign write_enable   = write_accept ? write_select_q : '0;
  assign command_commit = write_enable[SelCommand] && reg_write_strobe[0] && reg_write_data[0];

  always_comb begin
    irq_clear = '0;
    if (write_enable[SelIrqStatus]) irq_clear = irq_vector_t'(reg_write_data & write_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_q <= 1'b0;
      capture_start_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= write_enable[SelCommand] && reg_write_strobe[0] && reg_write_data[1];
      counter_clear_q <= write_enable[SelCommand] && reg_write_strobe[0] && reg_write_data[2];
      capture_start_q <= write_enable[SelMonCommand] && reg_write_strobe[0] && reg_write_data[0];
    end
  end

  // Register update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= cfg_reset_value();
      live_q   <= live_reset_value();
    end else begin
      if (write_enable[SelFeSkewTap]) begin
        shadow_q.fe.skew_tap[skew_write_lane][skew_write_tap] <= write_value[SelFeSkewTap][9:0];
      end
      if (write_enable[SelControl]) live_q.soft_reset <= write_value[SelControl][0];
      if (write_enable[SelMode]) begin
        shadow_q.mimo.mode <= mode_t'(write_value[SelMode][0]);
        shadow_q.foe.mode <= mode_t'(write_value[SelMode][0]);
        shadow_q.cpr.mode <= mode_t'(write_value[SelMode][0]);
        shadow_q.fsync.mode <= mode_t'(write_value[SelMode][0]);
        shadow_q.llr.mode <= mode_t'(write_value[SelMode][0]);
        shadow_q.fsync.diff_decode <= write_value[SelMode][1];
        shadow_q.llr.diff_decode <= write_value[SelMode][1];
      end
      if (write_enable[SelCdFixed]) live_q.cd_fixed_value <= write_cd;
      if (write_enable[SelSeqControl]) begin
        live_q.seq_enable <= write_value[SelSeqControl][0];
        live_q.cd_fixed <= write_value[SelSeqControl][1];
        live_q.relock_step <= acq_step_t'(write_relock_step);
        live_q.rde_enable <= write_value[SelSeqControl][8];
      end
      if (write_enable[SelIrqEnable]) begin
        live_q.irq_enable <= write_value[SelIrqEnable][IrqSources-1:0];
      end
      if (write_enable[SelCommitHold]) live_q.commit_hold <= write_value[SelCommitHold][7:0];
      if (write_enable[SelTimeoutCdScan]) live_q.timeout[0] <= write_value[SelTimeoutCdScan];
      if (write_enable[SelTimeoutClock]) live_q.timeout[1] <= write_value[SelTimeoutClock];
      if (write_enable[SelTimeoutCma]) live_q.timeout[2] <= write_value[SelTimeoutCma];
      if (write_enable[SelTimeoutFoe]) live_q.timeout[3] <= write_value[SelTimeoutFoe];
      if (write_enable[SelTimeoutFrame]) live_q.timeout[4] <= write_value[SelTimeoutFrame];
      if (write_enable[SelTimeoutCentre]) begin
        live_q.timeout[TimeoutCentre] <= write_value[SelTimeoutCentre];
      end
      if (write_enable[SelSettleBeats]) begin
        live_q.settle_beats <= write_value[SelSettleBeats][15:0];
      end
      if (write_enable[SelIntegrateBeats]) begin
        live_q.integrate_beats <= write_value[SelIntegrateBeats][15:0];
      end
      if (write_enable[SelCmaThreshold]) begin
        live_q.cma_threshold <= write_value[SelCmaThreshold][15:0];
        live_q.cma_threshold_16qam <= write_value[SelCmaThreshold][31:16];
      end
      if (write_enable[SelClockHold]) live_q.clock_hold <= write_value[SelClockHold][15:0];
      if (write_enable[SelLosThreshold]) begin
        live_q.los_threshold <= write_value[SelLosThreshold][23:0];
      end
      if (write_enable[SelLosBeats]) live_q.los_beats <= write_value[SelLosBeats][15:0];
      if (write_enable[SelLolWindow]) live_q.lol_window <= write_value[SelLolWindow][15:0];
      if (write_enable[SelLolErrors]) live_q.lol_errors <= write_value[SelLolErrors][15:0];
      if (write_enable[SelFeControl]) begin
        shadow_q.fe.dc_enable <= write_value[SelFeControl][0];
        shadow_q.fe.dc_leak_shift <= write_value[SelFeControl][7:4];
        shadow_q.fe.gsop_enable <= write_value[SelFeControl][8];
      end
      if (write_enable[SelFeGainXi]) shadow_q.fe.gain[LaneXi] <= write_value[SelFeGainXi][9:0];
      if (write_enable[SelFeGainXq]) shadow_q.fe.gain[LaneXq] <= write_value[SelFeGainXq][9:0];
      if (write_enable[SelFeGainYi]) shadow_q.fe.gain[LaneYi] <= write_value[SelFeGainYi][9:0];
      if (write_enable[SelFeGainYq]) shadow_q.fe.gain[LaneYq] <= write_value[SelFeGainYq][9:0];
      if (write_enable[SelCdcControl]) begin
        shadow_q.cdc.centre_enable <= write_value[SelCdcControl][0];
        shadow_q.cdc.centre_blocks_log2 <= write_value[SelCdcControl][6:4];
      end
      if (write_enable[SelCdcSampleRate]) begin
        shadow_q.cdc.sample_rate_mhz <= write_value[SelCdcSampleRate][17:0];
      end
      if (write_enable[SelCdcWavelength]) begin
        shadow_q.cdc.wavelength_pm <= write_value[SelCdcWavelength][15:0];
      end
      if (write_enable[SelTrLoop]) begin
        shadow_q.tr.kp_shift <= write_value[SelTrLoop][3:0];
        shadow_q.tr.ki_shift <= write_value[SelTrLoop][7:4];
        shadow_q.tr.metric_shift <= write_value[SelTrLoop][11:8];
      end
      if (write_enable[SelMimoControl]) begin
        shadow_q.mimo.mu_cma_shift <= write_value[SelMimoControl][3:0];
        shadow_q.mimo.mu_rde_shift <= write_value[SelMimoControl][7:4];
        shadow_q.mimo.singularity_window_log2 <= write_value[SelMimoControl][12:8];
        shadow_q.mimo.reseed_enable <= write_value[SelMimoControl][16];
        shadow_q.mimo.recentre_enable <= write_value[SelMimoControl][17];
        shadow_q.mimo.mu_qam_shift <= write_value[SelMimoControl][23:20];
      end
      if (write_enable[SelMimoSingularity]) begin
        shadow_q.mimo.singularity_threshold <= write_value[SelMimoSingularity][7:0];
      end
      if (write_enable[SelMimoTapSelect]) begin
        live_q.tap_filter <= write_value[SelMimoTapSelect][1:0];
        live_q.tap_index  <= write_value[SelMimoTapSelect][11:8];
      end
      if (write_enable[SelFoeControl]) begin
        shadow_q.foe.kp_shift <= write_value[SelFoeControl][3:0];
        shadow_q.foe.ki_shift <= write_value[SelFoeControl][7:4];
        shadow_q.foe.coarse_beats_log2 <= write_value[SelFoeControl][11:8];
      end
      if (write_enable[SelFsyncControl]) begin
        shadow_q.fsync.detect_threshold <= write_value[SelFsyncControl][5:0];
        shadow_q.fsync.missing_limit <= write_value[SelFsyncControl][11:8];
      end
      if (write_enable[SelMonCapture]) begin
        live_q.mon.capture_tap   <= capture_tap_t'(write_capture_tap);
        live_q.mon.capture_beats <= write_capture_beats;
      end
      if (write_enable[SelMonCaptureAddress]) begin
        live_q.mon.capture_address <= write_value[SelMonCaptureAddress];
      end
      if (write_enable[SelMonHistControl]) begin
        live_q.mon.hist_enable <= write_value[SelMonHistControl][0];
        live_q.mon.hist_freeze <= write_value[SelMonHistControl][1];
        live_q.mon.hist_source <= write_value[SelMonHistControl][5:4];
      end
    end
  end

endmodule
