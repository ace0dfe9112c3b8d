// Max-log demapper

module chd_llr
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input commit_t ctl_dp_commit,
    input llr_cfg_t ctl_llr_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // The counter clear has no counter to act on here
    input llr_ctrl_t ctl_llr_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                                                    fsync_llr_valid,
    input symbol_t   [          Pols-1:0][SymbolsPerBeat-1:0]      fsync_llr_symbol,
    input logic      [SymbolsPerBeat-1:0]                          fsync_llr_mask,
    input logic      [SymbolsPerBeat-1:0]                          fsync_llr_pilot,
    input logic      [          Pols-1:0][SymbolsPerBeat-1:0][1:0] fsync_llr_reference,
    input logic                                                    fsync_llr_sf_start,
    input beat_tag_t                                               fsync_llr_tag,

    output logic                                            llr_fec_valid,
    output llr_t        [SymbolsPerBeat-1:0][Pols-1:0][3:0] llr_fec_llr,
    output logic        [SymbolsPerBeat-1:0]                llr_fec_mask,
    output logic                                            llr_fec_sf_start,
    output mode_t                                           llr_fec_mode,
    output llr_status_t                                     llr_ctl_status,
    output llr_ring_t                                       llr_mimo_ring
);

  localparam int P = SymbolsPerBeat;
  localparam int ScaleWidth = 20;
  localparam int Latency = 5;
  localparam logic [ScaleWidth-1:0] ScaleDefault = ScaleWidth'(16384);

  /* verilator lint_off UNUSEDSIGNAL */
  // Differential decoding is done in the frame synchronizer
  llr_cfg_t cfg_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic valid_s1;
  symbol_t [Pols-1:0][P-1:0] symbol_s1;
  logic [P-1:0] mask_s1;
  logic [P-1:0] pilot_s1;
  logic [Pols-1:0][P-1:0][1:0] reference_s1;
  logic sf_start_s1;
  logic [ScaleWidth-1:0] scale_q;
  logic [ScaleWidth-1:0] scale_next;
  logic scale_ready;
  logic scale_taken;
  logic [Latency:2] valid_q;
  logic [Latency:2] sf_start_q;
  mode_t [Latency:2] mode_q;
  logic [Latency:2][P-1:0] mask_q;

  chd_cfg_commit #(
      .Width    ($bits(llr_cfg_t)),
      .OutDomain(1'b1)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_llr_cfg),
      .beat_valid   (fsync_llr_valid),
      .beat_tag     (fsync_llr_tag),
      .cfg_active   (cfg_active)
  );

  // Register the input beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (ctl_dp_reset) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= fsync_llr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fsync_llr_valid) begin
      symbol_s1 <= fsync_llr_symbol;
      mask_s1 <= fsync_llr_mask;
      pilot_s1 <= fsync_llr_pilot;
      reference_s1 <= fsync_llr_reference;
      sf_start_s1 <= fsync_llr_sf_start;
    end
  end

  // Take scale at superframe start
  assign scale_taken = fsync_llr_valid && fsync_llr_sf_start && scale_ready && !ctl_dp_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= ScaleDefault;
    end else if (ctl_dp_reset) begin
      scale_q <= ScaleDefault;
    end else if (scale_taken) begin
      scale_q <= scale_next;
    end
  end

  chd_llr_noise #(
      .SymbolsPerBeat(P)
  ) u_noise (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_reset),
      .beat_valid    (valid_s1),
      .beat_symbol   (symbol_s1),
      .beat_pilot    (pilot_s1),
      .beat_reference(reference_s1),
      .beat_sf_start (sf_start_s1),
      .beat_mode     (cfg_active.mode),
      .frame_locked  (ctl_llr_ctrl.frame_locked),
      .ring_clear    (ctl_llr_ctrl.ring_clear),
      .scale_taken   (scale_taken),
      .scale_ready   (scale_ready),
      .scale         (scale_next),
      .variance      (llr_ctl_status.noise_variance),
      .variance_valid(llr_ctl_status.noise_valid),
      .ring          (llr_mimo_ring)
  );


  // Delay the beat flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_reset) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:2], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    sf_start_q <= {sf_start_q[Latency-1:2], sf_start_s1};
    mode_q <= {mode_q[Latency-1:2], cfg_active.mode};
    mask_q <= {mask_q[Latency-1:2], mask_s1};
  end

  for (genvar index = 0; index < P; index++) begin : g_slice
    symbol_t [Pols-1:0] slice_symbol;

    assign slice_symbol[PolX] = symbol_s1[PolX][index];
    assign slice_symbol[PolY] = symbol_s1[PolY][index];

    chd_llr_slice u_slice (
        .clk      (clk),
        .symbol_s1(slice_symbol),
        .mask_s1  (mask_s1[index]),
        .mode_s1  (cfg_active.mode),
        .scale_s1 (scale_q),
        .mode_s3  (mode_q[3]),
        .mode_s4  (mode_q[4]),
        .llr_s5   (llr_fec_llr[index])
    );
  end

  // Gate output on frame lock
  assign llr_fec_valid = valid_q[Latency] && ctl_llr_ctrl.frame_locked && !ctl_dp_reset;
  assign llr_fec_mask = mask_q[Latency];
  assign llr_fec_sf_start = sf_start_q[Latency];
  assign llr_fec_mode = mode_q[Latency];

endmodule
