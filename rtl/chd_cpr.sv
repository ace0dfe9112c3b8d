// Carrier phase recovery

module chd_cpr
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int SubBlocks = SymbolsPerBeat / SubBlockSymbols
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input commit_t ctl_dp_commit,
    input cpr_cfg_t ctl_cpr_cfg,
    input cpr_ctrl_t ctl_cpr_ctrl,

    input logic                                     foe_cpr_valid,
    input polar_t    [Pols-1:0][SymbolsPerBeat-1:0] foe_cpr_polar,
    input beat_tag_t                                foe_cpr_tag,

    output logic               cpr_foe_valid,
    output logic signed [15:0] cpr_foe_slope,

    output logic                                       cpr_fsync_valid,
    output symbol_t     [Pols-1:0][SymbolsPerBeat-1:0] cpr_fsync_symbol,
    output logic        [Pols-1:0][     SubBlocks-1:0] cpr_fsync_marginal,
    output beat_tag_t                                  cpr_fsync_tag,
    output cpr_status_t                                cpr_ctl_status
);

  localparam int P = SymbolsPerBeat;
  localparam int Blocks = P / 8;
  localparam int Levels = $clog2(Blocks);
  localparam int AdvanceWidth = 14 + Levels;
  localparam int HoldDelay = 14;
  localparam int ReleaseToOutput = 40 + Levels;
  localparam int SlopeWidth = 16;

  // Take the committed settings
  cpr_cfg_t cfg;

  chd_cfg_commit #(
      .Width    ($bits(cpr_cfg_t)),
      .OutDomain(1'b1)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_cpr_cfg),
      .beat_valid   (foe_cpr_valid),
      .beat_tag     (foe_cpr_tag),
      .cfg_active   (cfg)
  );

  // Recover each polarization
  logic [Pols-1:0] release_beat;
  logic [Pols-1:0] slope_valid;
  logic [Pols-1:0][AdvanceWidth-1:0] advance;
  logic [Pols-1:0] out_valid;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    chd_cpr_pol #(
        .SymbolsPerBeat(P)
    ) u_pol (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (ctl_dp_reset),
        .clear       (ctl_cpr_ctrl.loop_reset),
        .mode        (cfg.mode),
        .in_valid    (foe_cpr_valid),
        .in_polar    (foe_cpr_polar[pol]),
        .release_beat(release_beat[pol]),
        .slope_valid (slope_valid[pol]),
        .advance     (advance[pol]),
        .out_valid   (out_valid[pol]),
        .out_symbol  (cpr_fsync_symbol[pol]),
        .out_marginal(cpr_fsync_marginal[pol])
    );
  end

  // Average advance into slope
  logic signed [AdvanceWidth:0] advance_sum;
  logic signed [AdvanceWidth:0] advance_mean;
  logic signed [SlopeWidth-1:0] slope_q;
  logic slope_valid_q;

  assign advance_sum = (AdvanceWidth + 1)'($signed(
      advance[0]
  )) + (AdvanceWidth + 1)'($signed(
      advance[1]
  ));
  assign advance_mean = advance_sum >>> 1;

  function automatic logic signed [SlopeWidth-1:0] saturate(logic signed [AdvanceWidth:0] value);
    if (value > (AdvanceWidth + 1)'(32767)) begin
      return 16'sd32767;
    end else if (value < -(AdvanceWidth + 1)'(32767)) begin
      return -16'sd32767;
    end
    return SlopeWidth'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_valid_q <= 1'b0;
      slope_q <= '0;
    end else if (ctl_dp_reset) begin
      slope_valid_q <= 1'b0;
      slope_q <= '0;
    end else begin
      slope_valid_q <= slope_valid[0];
      if (slope_valid[0]) begin
        slope_q <= saturate(advance_mean);
      end
    end
  end

  assign cpr_foe_valid = slope_valid_q && !ctl_dp_reset;
  assign cpr_foe_slope = slope_q;
  assign cpr_ctl_status.phase_slope = slope_q;

  // Carry tags beside held beat
  beat_tag_t arrival_tag;
  beat_tag_t held_tag_q;
  beat_tag_t released_tag_q;

  chd_cpr_delay #(
      .Width($bits(beat_tag_t)),
      .Depth(HoldDelay)
  ) u_arrival_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (foe_cpr_tag),
      .out_data(arrival_tag)
  );

  logic [HoldDelay-1:0] arrival_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= '0;
    end else if (ctl_dp_reset) begin
      arrival_valid_q <= '0;
    end else begin
      arrival_valid_q <= {arrival_valid_q[HoldDelay-2:0], foe_cpr_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_valid_q[HoldDelay-1]) begin
      held_tag_q <= arrival_tag;
    end
  end

  chd_cpr_delay #(
      .Width($bits(beat_tag_t)),
      .Depth(ReleaseToOutput)
  ) u_release_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (held_tag_q),
      .out_data(released_tag_q)
  );

  assign cpr_fsync_valid = out_valid[0] && !ctl_dp_reset;
  assign cpr_fsync_tag   = released_tag_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Pace the unit from polarization 0, because both polarizations run in step.
  logic unused_pol;
  assign unused_pol = ^{release_beat, slope_valid[1], out_valid[1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
