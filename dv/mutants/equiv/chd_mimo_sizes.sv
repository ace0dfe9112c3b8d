// Equalizer at two sizes

module chd_mimo_sizes
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    localparam int SmallSymbols = 16,
    localparam int LargeSymbols = 32
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ctl_dp_reset,
    input  commit_t                                     ctl_dp_commit,
    input  mimo_cfg_t                                   ctl_mimo_cfg,
    input  mimo_ctrl_t                                  ctl_mimo_ctrl,
    input  logic                                        tr_mimo_valid,
    input  beat_tag_t                                   tr_mimo_tag,
    input  logic                                        fsync_mimo_singularity,
    input  sample_t      [Pols-1:0][2*SmallSymbols-1:0] small_sample,
    input  sample_t      [Pols-1:0][2*LargeSymbols-1:0] large_sample,
    output logic                                        small_valid,
    output symbol_t      [Pols-1:0][  SmallSymbols-1:0] small_symbol,
    output beat_tag_t                                   small_tag,
    output mimo_status_t                                small_status,
    output logic                                        large_valid,
    output symbol_t      [Pols-1:0][  LargeSymbols-1:0] large_symbol,
    output beat_tag_t                                   large_tag,
    output mimo_status_t                                large_status
);

  chd_mimo #(
      .SymbolsPerBeat(SmallSymbols)
  ) u_small (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (ctl_dp_reset),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_mimo_cfg          (ctl_mimo_cfg),
      .ctl_mimo_ctrl         (ctl_mimo_ctrl),
      .tr_mimo_valid         (tr_mimo_valid),
      .tr_mimo_sample        (small_sample),
      .tr_mimo_tag           (tr_mimo_tag),
      .fsync_mimo_singularity(fsync_mimo_singularity),
      .mimo_foe_valid        (small_valid),
      .mimo_foe_symbol       (small_symbol),
      .mimo_foe_tag          (small_tag),
      .mimo_ctl_status       (small_status)
  );

  chd_mimo #(
      .SymbolsPerBeat(LargeSymbols)
  ) u_large (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (ctl_dp_reset),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_mimo_cfg          (ctl_mimo_cfg),
      .ctl_mimo_ctrl         (ctl_mimo_ctrl),
      .tr_mimo_valid         (tr_mimo_valid),
      .tr_mimo_sample        (large_sample),
      .tr_mimo_tag           (tr_mimo_tag),
      .fsync_mimo_singularity(fsync_mimo_singularity),
      .mimo_foe_valid        (large_valid),
      .mimo_foe_symbol       (large_symbol),
      .mimo_foe_tag          (large_tag),
      .mimo_ctl_status       (large_status)
  );

endmodule
