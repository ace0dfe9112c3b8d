// Carrier recovery testbench ports, instance and output log

  cpr_cfg_t ctl_cpr_cfg;
  cpr_ctrl_t ctl_cpr_ctrl;
  logic foe_cpr_valid;
  polar_t [Pols-1:0][P-1:0] foe_cpr_polar;
  beat_tag_t foe_cpr_tag;
  logic cpr_foe_valid;
  logic signed [15:0] cpr_foe_slope;
  logic cpr_fsync_valid;
  symbol_t [Pols-1:0][P-1:0] cpr_fsync_symbol;
  logic [Pols-1:0][P/SubBlockSymbols-1:0] cpr_fsync_marginal;
  beat_tag_t cpr_fsync_tag;
  cpr_status_t cpr_ctl_status;

  chd_cpr #(
      .SymbolsPerBeat(P)
  ) u_cpr (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_reset      (ctl_dp_reset),
      .ctl_dp_commit     (ctl_dp_commit),
      .ctl_cpr_cfg       (ctl_cpr_cfg),
      .ctl_cpr_ctrl      (ctl_cpr_ctrl),
      .foe_cpr_valid     (foe_cpr_valid),
      .foe_cpr_polar     (foe_cpr_polar),
      .foe_cpr_tag       (foe_cpr_tag),
      .cpr_foe_valid     (cpr_foe_valid),
      .cpr_foe_slope     (cpr_foe_slope),
      .cpr_fsync_valid   (cpr_fsync_valid),
      .cpr_fsync_symbol  (cpr_fsync_symbol),
      .cpr_fsync_marginal(cpr_fsync_marginal),
      .cpr_fsync_tag     (cpr_fsync_tag),
      .cpr_ctl_status    (cpr_ctl_status)
  );

  // Log an output beat's symbols
  task automatic log_symbols(input int handle, input int at_cycle);
    $fwrite(handle, "%0d %0d", at_cycle, int'(cpr_fsync_tag.out_beat));
    for (int pol = 0; pol < Pols; pol++) begin
      for (int n = 0; n < P; n++) $fwrite(handle, " %0d", int'(cpr_fsync_symbol[pol][n].re));
      for (int n = 0; n < P; n++) $fwrite(handle, " %0d", int'(cpr_fsync_symbol[pol][n].im));
    end
    $fwrite(handle, "\n");
  endtask
