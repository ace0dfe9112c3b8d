// Timing recovery testbench ports and instance

  logic ctl_dp_reset;
  commit_t ctl_dp_commit;
  tr_cfg_t ctl_tr_cfg;
  tr_ctrl_t ctl_tr_ctrl;
  logic cdc_tr_valid;
  sample_t [Pols-1:0][S:0] cdc_tr_sample;
  slip_t cdc_tr_window;
  beat_tag_t cdc_tr_tag;
  logic cdc_tr_edge_valid;
  spectrum_t [Pols-1:0][B-1:0] cdc_tr_edge_low;
  spectrum_t [Pols-1:0][B-1:0] cdc_tr_edge_high;
  logic tr_cdc_valid;
  tau_t tr_cdc_tau;
  slip_t tr_cdc_slip;
  logic tr_mimo_valid;
  sample_t [Pols-1:0][S-1:0] tr_mimo_sample;
  beat_tag_t tr_mimo_tag;
  tr_status_t tr_ctl_status;

  chd_tr #(
      .SymbolsPerBeat(P)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_reset     (ctl_dp_reset),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_tr_cfg       (ctl_tr_cfg),
      .ctl_tr_ctrl      (ctl_tr_ctrl),
      .cdc_tr_valid     (cdc_tr_valid),
      .cdc_tr_sample    (cdc_tr_sample),
      .cdc_tr_window    (cdc_tr_window),
      .cdc_tr_tag       (cdc_tr_tag),
      .cdc_tr_edge_valid(cdc_tr_edge_valid),
      .cdc_tr_edge_low  (cdc_tr_edge_low),
      .cdc_tr_edge_high (cdc_tr_edge_high),
      .tr_cdc_valid     (tr_cdc_valid),
      .tr_cdc_tau       (tr_cdc_tau),
      .tr_cdc_slip      (tr_cdc_slip),
      .tr_mimo_valid    (tr_mimo_valid),
      .tr_mimo_sample   (tr_mimo_sample),
      .tr_mimo_tag      (tr_mimo_tag),
      .tr_ctl_status    (tr_ctl_status)
  );

  // Hold every input idle
  task automatic idle_inputs();
    ctl_dp_reset = 1'b0;
    ctl_dp_commit = '0;
    ctl_tr_cfg = '0;
    ctl_tr_ctrl = '0;
    cdc_tr_valid = 1'b0;
    cdc_tr_sample = '0;
    cdc_tr_window = SlipNone;
    cdc_tr_tag = '0;
    cdc_tr_edge_valid = 1'b0;
    cdc_tr_edge_low = '0;
    cdc_tr_edge_high = '0;
  endtask
