// Control unit netlist reset from X

module tb_ctl_reset;
  import chd_pkg::*;
  import chd_ctl_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  fe_status_t fe_status = '0;
  cdc_status_t cdc_status = '0;
  tr_status_t tr_status = '0;
  mimo_status_t mimo_status = '0;
  foe_status_t foe_status = '0;
  cpr_status_t cpr_status = '0;
  fsync_status_t fsync_status = '0;
  llr_status_t llr_status = '0;
  llr_ring_t llr_ring = '0;
  mon_status_t mon_status = '0;
  hist_response_t hist_response = '0;

  logic awready, wready, bvalid, arready, rvalid, irq, dp_reset;
  logic [1:0] bresp, rresp;
  logic [31:0] rdata;
  commit_t dp_commit;
  fe_cfg_t fe_cfg;
  cdc_cfg_t cdc_cfg;
  tr_cfg_t tr_cfg;
  mimo_cfg_t mimo_cfg;
  foe_cfg_t foe_cfg;
  cpr_cfg_t cpr_cfg;
  fsync_cfg_t fsync_cfg;
  llr_cfg_t llr_cfg;
  mon_cfg_t mon_cfg;
  fe_ctrl_t fe_ctrl;
  cdc_ctrl_t cdc_ctrl;
  tr_ctrl_t tr_ctrl;
  mimo_ctrl_t mimo_ctrl;
  foe_ctrl_t foe_ctrl;
  cpr_ctrl_t cpr_ctrl;
  fsync_ctrl_t fsync_ctrl;
  llr_ctrl_t llr_ctrl;
  mon_ctrl_t mon_ctrl;
  hist_request_t hist_request;

  chd_ctl dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (1'b0),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (16'd0),
      .s_axil_awprot        (3'd0),
      .s_axil_wvalid        (1'b0),
      .s_axil_wready        (wready),
      .s_axil_wdata         (32'd0),
      .s_axil_wstrb         (4'd0),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (1'b0),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (1'b0),
      .s_axil_arready       (arready),
      .s_axil_araddr        (16'd0),
      .s_axil_arprot        (3'd0),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (1'b0),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .irq                  (irq),
      .ctl_dp_reset         (dp_reset),
      .ctl_dp_commit        (dp_commit),
      .ctl_fe_cfg           (fe_cfg),
      .ctl_cdc_cfg          (cdc_cfg),
      .ctl_tr_cfg           (tr_cfg),
      .ctl_mimo_cfg         (mimo_cfg),
      .ctl_foe_cfg          (foe_cfg),
      .ctl_cpr_cfg          (cpr_cfg),
      .ctl_fsync_cfg        (fsync_cfg),
      .ctl_llr_cfg          (llr_cfg),
      .ctl_mon_cfg          (mon_cfg),
      .ctl_fe_ctrl          (fe_ctrl),
      .ctl_cdc_ctrl         (cdc_ctrl),
      .ctl_tr_ctrl          (tr_ctrl),
      .ctl_mimo_ctrl        (mimo_ctrl),
      .ctl_foe_ctrl         (foe_ctrl),
      .ctl_cpr_ctrl         (cpr_ctrl),
      .ctl_fsync_ctrl       (fsync_ctrl),
      .ctl_llr_ctrl         (llr_ctrl),
      .ctl_mon_ctrl         (mon_ctrl),
      .ctl_mon_hist_request (hist_request),
      .mon_ctl_hist_response(hist_response),
      .fe_ctl_status        (fe_status),
      .fe_ctl_in_beat       (16'd0),
      .cdc_ctl_status       (cdc_status),
      .tr_ctl_status        (tr_status),
      .mimo_ctl_status      (mimo_status),
      .foe_ctl_status       (foe_status),
      .cpr_ctl_status       (cpr_status),
      .fsync_ctl_status     (fsync_status),
      .llr_ctl_status       (llr_status),
      .llr_ctl_ring         (llr_ring),
      .mon_ctl_status       (mon_status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({awready, wready, bvalid, bresp, arready, rvalid, rresp, irq, dp_reset,
                       dp_commit, fe_cfg, cdc_cfg, tr_cfg, mimo_cfg, foe_cfg, cpr_cfg,
                       fsync_cfg, llr_cfg, mon_cfg, fe_ctrl, cdc_ctrl, tr_ctrl, mimo_ctrl,
                       foe_ctrl, cpr_ctrl, fsync_ctrl, llr_ctrl, mon_ctrl, hist_request});
  endfunction

  // Report the read data
  function automatic void report_unchecked();
    $display("gate: read data %s after reset", $isunknown(rdata) ? "unknown" : "known");
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
