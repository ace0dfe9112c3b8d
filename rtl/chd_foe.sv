// Frequency offset estimation and removal

module chd_foe
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input commit_t ctl_dp_commit,
    input foe_cfg_t ctl_foe_cfg,
    input foe_ctrl_t ctl_foe_ctrl,

    input logic                                     mimo_foe_valid,
    input symbol_t   [Pols-1:0][SymbolsPerBeat-1:0] mimo_foe_symbol,
    input beat_tag_t                                mimo_foe_tag,

    input logic               cpr_foe_valid,
    input logic signed [15:0] cpr_foe_slope,

    output freq_t                                      foe_cdc_freq,
    output logic                                       foe_cpr_valid,
    output polar_t      [Pols-1:0][SymbolsPerBeat-1:0] foe_cpr_polar,
    output beat_tag_t                                  foe_cpr_tag,
    output foe_status_t                                foe_ctl_status
);

  localparam int P = SymbolsPerBeat;
  localparam int PolarWidth = MagWidth + 1;
  localparam int PolarStages = 14;
  localparam int PolarLatency = PolarStages + 3;
  localparam int Latency = PolarLatency + 2;

  // Committed configuration
  foe_cfg_t cfg;

  chd_cfg_commit #(
      .Width    ($bits(foe_cfg_t)),
      .OutDomain(1'b1)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_foe_cfg),
      .beat_valid   (mimo_foe_valid),
      .beat_tag     (mimo_foe_tag),
      .cfg_active   (cfg)
  );

  logic loop_clear;

  assign loop_clear = ctl_dp_reset || ctl_foe_ctrl.loop_reset;

  // Convert symbols to polar
  logic   [Pols-1:0][P-1:0] polar_valid;
  polar_t [Pols-1:0][P-1:0] polar;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    for (genvar n = 0; n < P; n++) begin : g_symbol
      logic signed [PolarWidth-1:0] magnitude;
      logic signed [PolarWidth-1:0] residual;
      logic side;

      chd_cordic #(
          .Vectoring (1'b1),
          .Width     (PolarWidth),
          .Stages    (PolarStages),
          .PhaseWidth(PhaseWidth),
          .Guard     (5),
          .AngleGuard(4),
          .Compensate(1'b1),
          .SideWidth (1)
      ) u_polar (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (ctl_dp_reset),
          .in_valid (mimo_foe_valid),
          .in_x     (PolarWidth'(mimo_foe_symbol[pol][n].re)),
          .in_y     (PolarWidth'(mimo_foe_symbol[pol][n].im)),
          .in_z     ('0),
          .in_side  (1'b0),
          .out_valid(polar_valid[pol][n]),
          .out_x    (magnitude),
          .out_y    (residual),
          .out_z    (polar[pol][n].phase),
          .out_side (side)
      );

      // Drop the sign bit, which vectoring always leaves clear
      assign polar[pol][n].mag = magnitude[MagWidth-1:0];

      /* verilator lint_off UNUSEDSIGNAL */
      // Residual and sign bits carry no information after vectoring
      logic unused_polar;
      assign unused_polar = ^{magnitude[PolarWidth-1], residual, side};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // Coarse estimate
  logic  coarse_valid;
  freq_t coarse_estimate;
  logic  coarse_done_q;

  chd_foe_coarse #(
      .SymbolsPerBeat(P)
  ) u_coarse (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (loop_clear),
      .start         (ctl_foe_ctrl.coarse_load),
      .mode          (cfg.mode),
      .beats_log2    (cfg.coarse_beats_log2),
      .polar_valid   (polar_valid[0][0]),
      .polar         (polar),
      .estimate_valid(coarse_valid),
      .estimate      (coarse_estimate)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_done_q <= 1'b0;
    end else if (loop_clear || ctl_foe_ctrl.coarse_load) begin
      coarse_done_q <= 1'b0;
    end else if (coarse_valid) begin
      coarse_done_q <= 1'b1;
    end
  end

  // Fine loop
  freq_t freq;

  chd_foe_loop #(
      .SymbolsPerBeat(P)
  ) u_loop (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (loop_clear),
      .enable     (ctl_foe_ctrl.fine_enable),
      .kp_shift   (cfg.kp_shift),
      .ki_shift   (cfg.ki_shift),
      .slope_valid(cpr_foe_valid),
      .slope      (cpr_foe_slope),
      .load       (coarse_valid),
      .load_value (coarse_estimate),
      .freq       (freq)
  );

  // Derotate the symbols
  logic nco_valid;

  chd_foe_nco #(
      .SymbolsPerBeat(P)
  ) u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (ctl_dp_reset),
      .clear      (loop_clear),
      .freq       (freq),
      .polar_valid(polar_valid[0][0]),
      .polar      (polar),
      .out_valid  (nco_valid),
      .out_polar  (foe_cpr_polar)
  );

  // Carry the tags
  beat_tag_t [Latency-1:0] tag_q;

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Latency-2:0], mimo_foe_tag};
  end

  assign foe_cpr_valid = nco_valid && !ctl_dp_reset;
  assign foe_cpr_tag = tag_q[Latency-1];
  assign foe_cdc_freq = freq;
  assign foe_ctl_status.nco_freq = freq;
  assign foe_ctl_status.coarse_done = coarse_done_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // One valid stands for all polar CORDICs because they run in step
  logic unused_valid;
  assign unused_valid = ^polar_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
