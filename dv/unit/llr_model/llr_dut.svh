// Demapper testbench outputs and instance

  logic llr_fec_valid;
  llr_t [P-1:0][Pols-1:0][3:0] llr_fec_llr;
  logic [P-1:0] llr_fec_mask;
  logic llr_fec_sf_start;
  mode_t llr_fec_mode;
  llr_status_t llr_ctl_status;
  llr_ring_t llr_mimo_ring;

  chd_llr #(
      .SymbolsPerBeat(P)
  ) dut_llr (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_dp_reset       (ctl_dp_reset),
      .ctl_dp_commit      (ctl_dp_commit),
      .ctl_llr_cfg        (ctl_llr_cfg),
      .ctl_llr_ctrl       (ctl_llr_ctrl),
      .fsync_llr_valid    (fsync_llr_valid),
      .fsync_llr_symbol   (fsync_llr_symbol),
      .fsync_llr_mask     (fsync_llr_mask),
      .fsync_llr_pilot    (fsync_llr_pilot),
      .fsync_llr_reference(fsync_llr_reference),
      .fsync_llr_sf_start (fsync_llr_sf_start),
      .fsync_llr_tag      (fsync_llr_tag),
      .llr_fec_valid      (llr_fec_valid),
      .llr_fec_llr        (llr_fec_llr),
      .llr_fec_mask       (llr_fec_mask),
      .llr_fec_sf_start   (llr_fec_sf_start),
      .llr_fec_mode       (llr_fec_mode),
      .llr_ctl_status     (llr_ctl_status),
      .llr_mimo_ring      (llr_mimo_ring)
  );
