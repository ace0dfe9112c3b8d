// Frame synchronizer testbench ports and instance

  fsync_cfg_t ctl_fsync_cfg = '0;
  fsync_ctrl_t ctl_fsync_ctrl = '0;
  logic cpr_fsync_valid = 1'b0;
  symbol_t [Pols-1:0][P-1:0] cpr_fsync_symbol = '0;
  logic [Pols-1:0][P/SubBlockSymbols-1:0] cpr_fsync_marginal = '0;
  beat_tag_t cpr_fsync_tag = '0;
  logic fsync_mimo_singularity;
  logic fsync_llr_valid;
  symbol_t [Pols-1:0][P-1:0] fsync_llr_symbol;
  logic [P-1:0] fsync_llr_mask;
  logic [P-1:0] fsync_llr_pilot;
  logic [Pols-1:0][P-1:0][1:0] fsync_llr_reference;
  logic fsync_llr_sf_start;
  beat_tag_t fsync_llr_tag;
  fsync_status_t fsync_ctl_status;

  chd_fsync #(
      .SymbolsPerBeat(P)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (ctl_dp_reset),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_fsync_cfg         (ctl_fsync_cfg),
      .ctl_fsync_ctrl        (ctl_fsync_ctrl),
      .cpr_fsync_valid       (cpr_fsync_valid),
      .cpr_fsync_symbol      (cpr_fsync_symbol),
      .cpr_fsync_marginal    (cpr_fsync_marginal),
      .cpr_fsync_tag         (cpr_fsync_tag),
      .fsync_mimo_singularity(fsync_mimo_singularity),
      .fsync_llr_valid       (fsync_llr_valid),
      .fsync_llr_symbol      (fsync_llr_symbol),
      .fsync_llr_mask        (fsync_llr_mask),
      .fsync_llr_pilot       (fsync_llr_pilot),
      .fsync_llr_reference   (fsync_llr_reference),
      .fsync_llr_sf_start    (fsync_llr_sf_start),
      .fsync_llr_tag         (fsync_llr_tag),
      .fsync_ctl_status      (fsync_ctl_status)
  );
