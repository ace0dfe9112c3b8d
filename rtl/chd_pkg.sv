// Shared types

package chd_pkg;

  // Element widths
  localparam int AdcWidth = 8;
  localparam int SampleWidth = 10;
  localparam int SpectrumWidth = 14;
  localparam int EqWidth = 12;
  localparam int TapWidth = 12;
  localparam int MagWidth = 12;
  localparam int PhaseWidth = 12;
  localparam int LlrWidth = 6;
  localparam int BeatNumberWidth = 16;
  localparam int TauWidth = 12;
  localparam int TauFracBits = 10;
  localparam int CdWidth = 16;
  localparam int CounterWidth = 16;
  localparam int FreqWidth = 24;
  localparam int MetricWidth = 24;
  localparam int CentreWidth = 8;

  // Framing constants
  localparam int SuperframeSymbols = 8192;
  localparam int TrainingSymbols = 64;
  localparam int PilotSpacing = 64;
  localparam int CdLimitPsNm = 2600;

  // Equalizer symbol scale
  localparam int QamUnit = 256;
  localparam int QpskLevel = 512;

  // RDE ring offset from the pilot noise estimate
  localparam int RingOffsetWidth = 17;
  localparam int RingPowerWidth = 21;
  localparam int RingVarianceMin = 36;
  localparam int RingVarianceMax = 3641;
  localparam int RingPilotErrorLimit = 31;

  // Carrier phase sub-block
  localparam int SubBlockSymbols = 8;

  // Lanes and polarizations
  localparam int Lanes = 4;
  localparam int LaneXi = 0;
  localparam int LaneXq = 1;
  localparam int LaneYi = 2;
  localparam int LaneYq = 3;
  localparam int Pols = 2;
  localparam int PolX = 0;
  localparam int PolY = 1;
  localparam int SkewTaps = 8;
  localparam int MimoTaps = 15;
  localparam int ResetSyncStages = 2;

  typedef logic signed [AdcWidth-1:0] adc_sample_t;
  typedef logic [BeatNumberWidth-1:0] beat_number_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic signed [TauWidth-1:0] tau_t;
  typedef logic signed [CdWidth-1:0] cd_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [FreqWidth-1:0] freq_t;
  typedef logic [MetricWidth-1:0] metric_t;
  typedef logic signed [LlrWidth-1:0] llr_t;

  typedef struct packed {
    logic signed [SampleWidth-1:0] re;
    logic signed [SampleWidth-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [SpectrumWidth-1:0] re;
    logic signed [SpectrumWidth-1:0] im;
  } spectrum_t;

  typedef struct packed {
    logic signed [EqWidth-1:0] re;
    logic signed [EqWidth-1:0] im;
  } symbol_t;

  typedef struct packed {
    logic signed [TapWidth-1:0] re;
    logic signed [TapWidth-1:0] im;
  } tap_t;

  typedef struct packed {
    logic [MagWidth-1:0] mag;
    phase_t phase;
  } polar_t;

  // Beat tags
  typedef struct packed {
    beat_number_t in_beat;
    beat_number_t out_beat;
  } beat_tag_t;

  typedef enum logic [1:0] {
    SlipNone = 2'd0,
    SlipAdvance = 2'd1,
    SlipRetard = 2'd2
  } slip_t;

  typedef enum logic {
    ModeQpsk  = 1'b0,
    Mode16qam = 1'b1
  } mode_t;

  typedef enum logic [2:0] {
    TapAdc  = 3'd0,
    TapFe   = 3'd1,
    TapTr   = 3'd2,
    TapMimo = 3'd3,
    TapCpr  = 3'd4
  } capture_tap_t;

  typedef enum logic [2:0] {
    StepIdle = 3'd0,
    StepCdScan = 3'd1,
    StepClock = 3'd2,
    StepCma = 3'd3,
    StepFoe = 3'd4,
    StepFrame = 3'd5,
    StepTrack = 3'd6,
    StepCentre = 3'd7
  } acq_step_t;

  // Frozen set commit
  typedef struct packed {
    logic request;
    logic immediate;
    beat_number_t in_beat;
    beat_number_t out_beat;
  } commit_t;

  // Committed register set per unit
  typedef struct packed {
    logic dc_enable;
    logic [3:0] dc_leak_shift;
    logic [Lanes-1:0][9:0] gain;
    logic [Lanes-1:0][SkewTaps-1:0][9:0] skew_tap;
    logic gsop_enable;
  } fe_cfg_t;

  typedef struct packed {
    logic [17:0] sample_rate_mhz;
    logic [15:0] wavelength_pm;
    logic centre_enable;
    logic [2:0] centre_blocks_log2;
  } cdc_cfg_t;

  typedef struct packed {
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    logic [3:0] metric_shift;
  } tr_cfg_t;

  typedef struct packed {
    mode_t mode;
    logic [3:0] mu_cma_shift;
    logic [3:0] mu_rde_shift;
    logic [3:0] mu_qam_shift;
    logic [4:0] singularity_window_log2;
    logic [7:0] singularity_threshold;
    logic reseed_enable;
    logic recentre_enable;
  } mimo_cfg_t;

  typedef struct packed {
    mode_t mode;
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    logic [3:0] coarse_beats_log2;
  } foe_cfg_t;

  typedef struct packed {mode_t mode;} cpr_cfg_t;

  typedef struct packed {
    mode_t mode;
    logic diff_decode;
    logic [5:0] detect_threshold;
    logic [3:0] missing_limit;
  } fsync_cfg_t;

  typedef struct packed {
    mode_t mode;
    logic  diff_decode;
  } llr_cfg_t;

  typedef struct packed {
    capture_tap_t capture_tap;
    logic [6:0] capture_beats;
    logic [31:0] capture_address;
    logic hist_enable;
    logic hist_freeze;
    logic [1:0] hist_source;
  } mon_cfg_t;

  // Live controls
  typedef struct packed {logic counter_clear;} fe_ctrl_t;

  typedef struct packed {
    cd_t  cd_ps_nm;
    logic centre_search;
    logic centre_track;
  } cdc_ctrl_t;

  typedef struct packed {
    logic loop_enable;
    logic loop_reset;
    logic rate_preload;
    logic counter_clear;
  } tr_ctrl_t;

  typedef struct packed {
    logic tap_reset;
    logic update_enable;
    logic rde_enable;
    logic track;
    logic [1:0] tap_filter;
    logic [3:0] tap_index;
    logic counter_clear;
  } mimo_ctrl_t;

  typedef struct packed {
    logic coarse_load;
    logic fine_enable;
    logic loop_reset;
  } foe_ctrl_t;

  typedef struct packed {logic loop_reset;} cpr_ctrl_t;

  typedef struct packed {
    logic search_restart;
    logic counter_clear;
  } fsync_ctrl_t;

  typedef struct packed {
    logic frame_locked;
    logic counter_clear;
    logic ring_clear;
  } llr_ctrl_t;

  typedef struct packed {
    logic capture_start;
    logic counter_clear;
  } mon_ctrl_t;

  // Histogram access
  typedef struct packed {
    logic valid;
    logic clear;
    logic pol;
    logic [9:0] bin;
  } hist_request_t;

  typedef struct packed {
    logic valid;
    logic [15:0] count;
  } hist_response_t;

  // Live status
  typedef struct packed {
    logic [Lanes-1:0][CounterWidth-1:0] clip_count;
    logic [23:0] power;
    logic power_valid;
  } fe_status_t;

  typedef struct packed {
    logic [3:0] fft_saturated;
    logic coef_busy;
    cd_t cd_active;
    logic signed [CentreWidth-1:0] centre;
    logic centre_done;
  } cdc_status_t;

  typedef struct packed {
    metric_t metric;
    logic metric_valid;
    logic locked;
    tau_t tau;
    freq_t rate;
    logic overflow;
    counter_t overflow_count;
    counter_t slip_count;
  } tr_status_t;

  typedef struct packed {
    tap_t tap;
    logic [Pols-1:0][15:0] error_power;
    counter_t singularity_count;
    logic [Pols-1:0] rde;
    logic ring_valid;
    logic [RingOffsetWidth-1:0] ring_offset;
    logic [Pols-1:0][3:0] recentre_shift;
    counter_t recentre_count;
  } mimo_status_t;

  typedef struct packed {
    freq_t nco_freq;
    logic  coarse_done;
  } foe_status_t;

  typedef struct packed {logic signed [15:0] phase_slope;} cpr_status_t;

  typedef struct packed {
    logic locked;
    logic word_found;
    logic swapped;
    logic [1:0] quadrant_x;
    logic [1:0] quadrant_y;
    logic singularity;
    counter_t slip_count;
    counter_t pilot_error_count;
    counter_t pilot_count;
    logic [7:0] pilot_error_increment;
    logic [7:0] pilot_increment;
    beat_number_t sf_out_beat;
    beat_number_t sf_in_beat;
    logic sf_tag_valid;
  } fsync_status_t;

  typedef struct packed {
    logic [15:0] noise_variance;
    logic noise_valid;
  } llr_status_t;

  // Noise estimate handed to the equalizer rings
  typedef struct packed {
    logic valid;
    logic [RingOffsetWidth-1:0] offset;
  } llr_ring_t;

  // RDE ring powers and thresholds
  typedef struct packed {
    logic [RingPowerWidth-1:0] inner;
    logic [RingPowerWidth-1:0] middle;
    logic [RingPowerWidth-1:0] outer;
    logic [RingPowerWidth-1:0] low_limit;
    logic [RingPowerWidth-1:0] high_limit;
  } ring_power_t;

  typedef struct packed {
    logic [15:0] snr_db_q8;
    logic [15:0] input_snr_db_q8;
    counter_t pilot_bit_errors;
    logic capture_busy;
    logic capture_done;
    logic capture_error;
  } mon_status_t;

  // Coarse frequency estimator acceptance threshold, in units of the uncompensated
  // angle CORDIC magnitude, for a window of 2^window_log2 beats. A threshold above
  // the magnitude's full scale is held at 8,192, which the saturated magnitude never reaches.
  function automatic logic [13:0] foe_coarse_threshold(int symbols_per_beat, int window_log2);
    real value;
    int  shift;
    shift = ($clog2(2 * symbols_per_beat) > 4) ? $clog2(2 * symbols_per_beat) - 4 : 0;
    value = 16.0 * 511.0 * 1.64676 * $sqrt(2.0 * symbols_per_beat * 2.0 ** window_log2)
        / (2.0 ** shift * 2.0 ** window_log2);
    value = $ceil(value);
    if (value > 8192.0) value = 8192.0;
    return 14'($rtoi(value));
  endfunction

endpackage
