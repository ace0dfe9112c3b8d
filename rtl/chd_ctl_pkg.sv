// Control unit types

package chd_ctl_pkg;

  import chd_pkg::*;

  localparam int IrqSources = 9;
  localparam int StepCount = 7;
  localparam int TimeoutCentre = StepCount - 2;
  localparam int HistTimeoutCycles = 32;

  // Interrupt source bits
  localparam int IrqFftSaturation = 0;
  localparam int IrqGearboxOverflow = 1;
  localparam int IrqLossOfSignal = 2;
  localparam int IrqLossOfLock = 3;
  localparam int IrqSingularity = 4;
  localparam int IrqCycleSlip = 5;
  localparam int IrqCaptureDone = 6;
  localparam int IrqCaptureError = 7;
  localparam int IrqAcqTimeout = 8;

  typedef logic [IrqSources-1:0] irq_vector_t;

  // Live controls, bit 0 last
  typedef struct packed {
    logic cdc_centre_track;
    logic cdc_centre_search;
    logic llr_frame_locked;
    logic fsync_search_restart;
    logic cpr_loop_reset;
    logic foe_loop_reset;
    logic foe_fine_enable;
    logic foe_coarse_load;
    logic mimo_rde_enable;
    logic mimo_update_enable;
    logic mimo_tap_reset;
    logic tr_rate_preload;
    logic tr_loop_reset;
    logic tr_loop_enable;
  } seq_outputs_t;

  // Shadow and frozen register set
  typedef struct packed {
    fe_cfg_t fe;
    cdc_cfg_t cdc;
    tr_cfg_t tr;
    mimo_cfg_t mimo;
    foe_cfg_t foe;
    cpr_cfg_t cpr;
    fsync_cfg_t fsync;
    llr_cfg_t llr;
  } cfg_set_t;

  // Live registers
  typedef struct packed {
    logic soft_reset;
    cd_t cd_fixed_value;
    logic seq_enable;
    logic cd_fixed;
    acq_step_t relock_step;
    logic rde_enable;
    irq_vector_t irq_enable;
    logic [7:0] commit_hold;
    logic [StepCount-2:0][31:0] timeout;
    logic [15:0] settle_beats;
    logic [15:0] integrate_beats;
    logic [15:0] cma_threshold;
    logic [15:0] cma_threshold_16qam;
    logic [15:0] clock_hold;
    logic [23:0] los_threshold;
    logic [15:0] los_beats;
    logic [15:0] lol_window;
    logic [15:0] lol_errors;
    logic [1:0] tap_filter;
    logic [3:0] tap_index;
    mon_cfg_t mon;
  } live_set_t;

  // Sequencer state seen by software
  typedef struct packed {
    acq_step_t step;
    logic signal_lost;
    logic frame_locked;
    logic centre_timeout;
    seq_outputs_t outputs;
    cd_t cd;
    logic [StepCount-1:0][31:0] step_beats;
    logic [31:0] acq_beats;
  } seq_report_t;

  // Register reset values
  localparam int SkewUnityTap = 3;
  localparam int UnityGain = 256;

  function automatic cfg_set_t cfg_reset_value();
    cfg_set_t value;
    value = '0;
    value.fe.dc_enable = 1'b1;
    value.fe.dc_leak_shift = 4'd10;
    value.fe.gsop_enable = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      value.fe.gain[lane] = 10'(UnityGain);
      value.fe.skew_tap[lane][SkewUnityTap] = 10'(UnityGain);
    end
    value.cdc.sample_rate_mhz = 18'd128000;
    value.cdc.wavelength_pm = 16'd50000;
    value.cdc.centre_enable = 1'b1;
    value.cdc.centre_blocks_log2 = 3'd5;
    value.tr.kp_shift = 4'd6;
    value.tr.ki_shift = 4'd12;
    value.tr.metric_shift = 4'd4;
    value.mimo.mu_cma_shift = 4'd8;
    value.mimo.mu_rde_shift = 4'd10;
    value.mimo.mu_qam_shift = 4'd10;
    value.mimo.singularity_window_log2 = 5'd8;
    value.mimo.singularity_threshold = 8'd192;
    value.mimo.reseed_enable = 1'b1;
    value.mimo.recentre_enable = 1'b1;
    value.foe.kp_shift = 4'd4;
    value.foe.ki_shift = 4'd7;
    value.foe.coarse_beats_log2 = 4'd8;
    value.fsync.detect_threshold = 6'd48;
    value.fsync.missing_limit = 4'd3;
    return value;
  endfunction

  function automatic live_set_t live_reset_value();
    live_set_t value;
    value = '0;
    value.seq_enable = 1'b1;
    value.rde_enable = 1'b1;
    value.relock_step = StepCma;
    value.commit_hold = 8'd6;
    value.timeout[0] = 32'd32768;
    value.timeout[1] = 32'd8192;
    value.timeout[2] = 32'd4096;
    value.timeout[3] = 32'd4096;
    value.timeout[4] = 32'd8192;
    value.timeout[TimeoutCentre] = 32'd4096;
    value.settle_beats = 16'd32;
    value.integrate_beats = 16'd64;
    value.cma_threshold = 16'd4096;
    value.cma_threshold_16qam = 16'd5200;
    value.clock_hold = 16'd1088;
    value.los_threshold = 24'd256;
    value.los_beats = 16'd16;
    value.lol_window = 16'd1024;
    value.lol_errors = 16'd128;
    value.mon.capture_tap = TapAdc;
    value.mon.capture_beats = 7'd64;
    return value;
  endfunction

endpackage
