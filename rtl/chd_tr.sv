// Timing recovery and gearbox

module chd_tr
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int BandBins = 3 * SymbolsPerBeat / 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ctl_dp_reset,
    input  commit_t                             ctl_dp_commit,
    input  tr_cfg_t                             ctl_tr_cfg,
    input  tr_ctrl_t                            ctl_tr_ctrl,
    input  logic                                cdc_tr_valid,
    input  sample_t    [Pols-1:0][   Samples:0] cdc_tr_sample,
    input  slip_t                               cdc_tr_window,
    input  beat_tag_t                           cdc_tr_tag,
    input  logic                                cdc_tr_edge_valid,
    input  spectrum_t  [Pols-1:0][BandBins-1:0] cdc_tr_edge_low,
    input  spectrum_t  [Pols-1:0][BandBins-1:0] cdc_tr_edge_high,
    output logic                                tr_cdc_valid,
    output tau_t                                tr_cdc_tau,
    output slip_t                               tr_cdc_slip,
    output logic                                tr_mimo_valid,
    output sample_t    [Pols-1:0][ Samples-1:0] tr_mimo_sample,
    output beat_tag_t                           tr_mimo_tag,
    output tr_status_t                          tr_ctl_status
);

  localparam int WidthError = 18;
  localparam int WidthRotation = 16;

  // Commit the configuration
  tr_cfg_t cfg;

  chd_cfg_commit #(
      .Width    ($bits(tr_cfg_t)),
      .OutDomain(1'b0)
  ) u_cfg_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_tr_cfg),
      .beat_valid   (cdc_tr_valid),
      .beat_tag     (cdc_tr_tag),
      .cfg_active   (cfg)
  );

  // Detect the timing error
  logic error_valid;
  logic signed [WidthError-1:0] error;
  logic signed [WidthError-1:0] error_real;
  metric_t metric;
  logic metric_valid;
  logic rotation_valid;
  logic signed [WidthRotation-1:0] rotation_re;
  logic signed [WidthRotation-1:0] rotation_im;

  chd_tr_detect #(
      .Bins(BandBins)
  ) u_detect (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_reset),
      .metric_shift  (cfg.metric_shift),
      .edge_valid    (cdc_tr_edge_valid),
      .edge_low      (cdc_tr_edge_low),
      .edge_high     (cdc_tr_edge_high),
      .error_valid   (error_valid),
      .error         (error),
      .error_real    (error_real),
      .metric        (metric),
      .metric_valid  (metric_valid),
      .rotation_valid(rotation_valid),
      .rotation_re   (rotation_re),
      .rotation_im   (rotation_im)
  );

  // Restart the rotation average when a loop reset begins. Turns seen while the loop was closed
  // are near zero and would pull the next preload towards it.
  logic loop_reset_q;
  logic rotation_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_reset_q <= 1'b1;
    end else begin
      loop_reset_q <= ctl_tr_ctrl.loop_reset;
    end
  end

  assign rotation_restart = ctl_dp_reset || (ctl_tr_ctrl.loop_reset && !loop_reset_q);

  // Measure the rotation
  freq_t preload_rate;

  chd_tr_rotation #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_rotation (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (rotation_restart),
      .sample_valid(rotation_valid),
      .sample_re   (rotation_re),
      .sample_im   (rotation_im),
      .preload_rate(preload_rate)
  );

  // Filter the loop
  logic  slip_done;
  tau_t  tau_status;
  freq_t rate;
  logic  locked;
  logic  slip_event;

  assign slip_done = cdc_tr_valid && cdc_tr_window != SlipNone;

  chd_tr_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_reset),
      .kp_shift    (cfg.kp_shift),
      .ki_shift    (cfg.ki_shift),
      .loop_enable (ctl_tr_ctrl.loop_enable),
      .loop_reset  (ctl_tr_ctrl.loop_reset),
      .rate_preload(ctl_tr_ctrl.rate_preload),
      .preload_rate(preload_rate),
      .block_valid (cdc_tr_valid),
      .slip_done   (slip_done),
      .error_valid (error_valid),
      .error       (error),
      .error_real  (error_real),
      .tau_valid   (tr_cdc_valid),
      .tau         (tr_cdc_tau),
      .slip        (tr_cdc_slip),
      .tau_status  (tau_status),
      .rate        (rate),
      .locked      (locked),
      .slip_event  (slip_event)
  );

  // Repack blocks into beats
  logic overflow;
  counter_t overflow_count;

  chd_tr_gearbox #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_gearbox (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_reset),
      .counter_clear (ctl_tr_ctrl.counter_clear),
      .block_valid   (cdc_tr_valid),
      .block_sample  (cdc_tr_sample),
      .block_window  (cdc_tr_window),
      .block_in_beat (cdc_tr_tag.in_beat),
      .beat_valid    (tr_mimo_valid),
      .beat_sample   (tr_mimo_sample),
      .beat_tag      (tr_mimo_tag),
      .overflow      (overflow),
      .overflow_count(overflow_count)
  );

  // Count slips
  counter_t slip_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_count_q <= '0;
    end else if (ctl_dp_reset || ctl_tr_ctrl.counter_clear) begin
      slip_count_q <= '0;
    end else if (slip_event && slip_count_q != '1) begin
      slip_count_q <= slip_count_q + 1'b1;
    end
  end

  // Collect status
  always_comb begin
    tr_ctl_status.metric = metric;
    tr_ctl_status.metric_valid = metric_valid;
    tr_ctl_status.locked = locked;
    tr_ctl_status.tau = tau_status;
    tr_ctl_status.rate = rate;
    tr_ctl_status.overflow = overflow;
    tr_ctl_status.overflow_count = overflow_count;
    tr_ctl_status.slip_count = slip_count_q;
  end

endmodule
