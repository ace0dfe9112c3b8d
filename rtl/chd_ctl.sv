// Control unit

module chd_ctl
  import chd_pkg::*;
  import chd_ctl_pkg::*;
#(
    parameter int SymbolsPerBeat = 128
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        irq,

    // Datapath control
    output logic       ctl_dp_reset,
    output commit_t    ctl_dp_commit,
    output fe_cfg_t    ctl_fe_cfg,
    output cdc_cfg_t   ctl_cdc_cfg,
    output tr_cfg_t    ctl_tr_cfg,
    output mimo_cfg_t  ctl_mimo_cfg,
    output foe_cfg_t   ctl_foe_cfg,
    output cpr_cfg_t   ctl_cpr_cfg,
    output fsync_cfg_t ctl_fsync_cfg,
    output llr_cfg_t   ctl_llr_cfg,
    output mon_cfg_t   ctl_mon_cfg,

    output fe_ctrl_t    ctl_fe_ctrl,
    output cdc_ctrl_t   ctl_cdc_ctrl,
    output tr_ctrl_t    ctl_tr_ctrl,
    output mimo_ctrl_t  ctl_mimo_ctrl,
    output foe_ctrl_t   ctl_foe_ctrl,
    output cpr_ctrl_t   ctl_cpr_ctrl,
    output fsync_ctrl_t ctl_fsync_ctrl,
    output llr_ctrl_t   ctl_llr_ctrl,
    output mon_ctrl_t   ctl_mon_ctrl,

    output hist_request_t  ctl_mon_hist_request,
    input  hist_response_t mon_ctl_hist_response,

    // Unit status
    input fe_status_t    fe_ctl_status,
    input beat_number_t  fe_ctl_in_beat,
    input cdc_status_t   cdc_ctl_status,
    input tr_status_t    tr_ctl_status,
    input mimo_status_t  mimo_ctl_status,
    input foe_status_t   foe_ctl_status,
    input cpr_status_t   cpr_ctl_status,
    input fsync_status_t fsync_ctl_status,
    input llr_status_t   llr_ctl_status,
    /* verilator lint_off UNUSEDSIGNAL */
    // The register shows the offset as chd_mimo holds it
    input llr_ring_t     llr_ctl_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    input mon_status_t   mon_ctl_status
);

  logic reg_write_valid;
  logic [15:2] reg_write_address;
  logic [31:0] reg_write_data;
  logic [3:0] reg_write_strobe;
  logic reg_write_error;
  logic [15:2] reg_read_address;
  logic [31:0] reg_read_data;
  logic reg_read_error;

  cfg_set_t shadow_set;
  cfg_set_t frozen_set;
  live_set_t live_set;
  logic command_commit;
  logic command_restart;
  logic counter_clear;
  logic capture_start;
  irq_vector_t irq_clear;
  irq_vector_t irq_status;
  logic commit_busy;
  logic commit_waiting;
  logic frame_locked;
  logic ring_clear;
  logic gearbox_event;
  logic event_loss_of_signal;
  logic event_loss_of_lock;
  logic event_timeout;
  seq_outputs_t seq_outputs;
  cd_t seq_cd;
  seq_report_t seq_report;

  // Protection bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};
  /* verilator lint_on UNUSEDSIGNAL */

  chd_ctl_axil u_axil (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .reg_write_valid      (reg_write_valid),
      .reg_write_address    (reg_write_address),
      .reg_write_data       (reg_write_data),
      .reg_write_strobe     (reg_write_strobe),
      .reg_write_error      (reg_write_error),
      .reg_read_address     (reg_read_address),
      .reg_read_data        (reg_read_data),
      .reg_read_error       (reg_read_error),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(mon_ctl_hist_response)
  );

  chd_ctl_regfile #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_regfile (
      .clk              (clk),
      .rst_n            (rst_n),
      .aw_take          (s_axil_awvalid && s_axil_awready),
      .aw_address       (s_axil_awaddr[15:2]),
      .ar_take          (s_axil_arvalid && s_axil_arready),
      .ar_address       (s_axil_araddr[15:2]),
      .reg_write_valid  (reg_write_valid),
      .reg_write_address(reg_write_address),
      .reg_write_data   (reg_write_data),
      .reg_write_strobe (reg_write_strobe),
      .reg_write_error  (reg_write_error),
      .reg_read_address (reg_read_address),
      .reg_read_data    (reg_read_data),
      .reg_read_error   (reg_read_error),
      .shadow_set       (shadow_set),
      .live_set         (live_set),
      .command_commit   (command_commit),
      .restart_q        (command_restart),
      .counter_clear_q  (counter_clear),
      .capture_start_q  (capture_start),
      .irq_clear        (irq_clear),
      .commit_busy      (commit_busy),
      .commit_waiting   (commit_waiting),
      .irq_status       (irq_status),
      .seq_report       (seq_report),
      .fe_ctl_status    (fe_ctl_status),
      .cdc_ctl_status   (cdc_ctl_status),
      .tr_ctl_status    (tr_ctl_status),
      .mimo_ctl_status  (mimo_ctl_status),
      .foe_ctl_status   (foe_ctl_status),
      .cpr_ctl_status   (cpr_ctl_status),
      .fsync_ctl_status (fsync_ctl_status),
      .llr_ctl_status   (llr_ctl_status),
      .llr_ctl_ring     (llr_ctl_ring),
      .mon_ctl_status   (mon_ctl_status)
  );

  chd_ctl_commit #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_dp_reset    (ctl_dp_reset),
      .command_commit  (command_commit),
      .shadow_set      (shadow_set),
      .commit_hold     (live_set.commit_hold),
      .frame_locked    (frame_locked),
      .fe_ctl_in_beat  (fe_ctl_in_beat),
      .fsync_ctl_status(fsync_ctl_status),
      .frozen_set      (frozen_set),
      .ctl_dp_commit   (ctl_dp_commit),
      .commit_busy     (commit_busy),
      .commit_waiting  (commit_waiting)
  );

  chd_ctl_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_reset        (ctl_dp_reset),
      .live_set            (live_set),
      .command_restart     (command_restart),
      .mimo_mode           (frozen_set.mimo.mode),
      .centre_enable       (frozen_set.cdc.centre_enable),
      .gearbox_event       (gearbox_event),
      .fe_ctl_status       (fe_ctl_status),
      .cdc_ctl_status      (cdc_ctl_status),
      .tr_ctl_status       (tr_ctl_status),
      .mimo_ctl_status     (mimo_ctl_status),
      .foe_ctl_status      (foe_ctl_status),
      .fsync_ctl_status    (fsync_ctl_status),
      .seq_outputs         (seq_outputs),
      .seq_cd              (seq_cd),
      .frame_locked        (frame_locked),
      .ring_clear          (ring_clear),
      .event_loss_of_signal(event_loss_of_signal),
      .event_loss_of_lock  (event_loss_of_lock),
      .event_timeout       (event_timeout),
      .seq_report          (seq_report)
  );

  chd_ctl_irq u_irq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cdc_ctl_status      (cdc_ctl_status),
      .tr_ctl_status       (tr_ctl_status),
      .mimo_ctl_status     (mimo_ctl_status),
      .fsync_ctl_status    (fsync_ctl_status),
      .mon_ctl_status      (mon_ctl_status),
      .event_loss_of_signal(event_loss_of_signal),
      .event_loss_of_lock  (event_loss_of_lock),
      .event_timeout       (event_timeout),
      .irq_clear           (irq_clear),
      .irq_enable          (live_set.irq_enable),
      .irq_status          (irq_status),
      .gearbox_event       (gearbox_event),
      .irq                 (irq)
  );

  // Unit configuration
  assign ctl_dp_reset = live_set.soft_reset;
  assign ctl_fe_cfg = frozen_set.fe;
  assign ctl_cdc_cfg = frozen_set.cdc;
  assign ctl_tr_cfg = frozen_set.tr;
  assign ctl_mimo_cfg = frozen_set.mimo;
  assign ctl_foe_cfg = frozen_set.foe;
  assign ctl_cpr_cfg = frozen_set.cpr;
  assign ctl_fsync_cfg = frozen_set.fsync;
  assign ctl_llr_cfg = frozen_set.llr;
  assign ctl_mon_cfg = live_set.mon;

  // Decode chd_mimo's track control
  logic mimo_track;

  assign mimo_track = (seq_report.step == StepFoe) || (seq_report.step == StepFrame)
      || (seq_report.step == StepTrack);

  // Live controls
  assign ctl_fe_ctrl = '{counter_clear: counter_clear};
  assign ctl_cdc_ctrl = '{
          cd_ps_nm: seq_cd,
          centre_search: seq_outputs.cdc_centre_search,
          centre_track: seq_outputs.cdc_centre_track
      };
  assign ctl_tr_ctrl = '{
          loop_enable: seq_outputs.tr_loop_enable,
          loop_reset: seq_outputs.tr_loop_reset,
          rate_preload: seq_outputs.tr_rate_preload,
          counter_clear: counter_clear
      };
  assign ctl_mimo_ctrl = '{
          tap_reset: seq_outputs.mimo_tap_reset,
          update_enable: seq_outputs.mimo_update_enable,
          rde_enable: seq_outputs.mimo_rde_enable,
          track: mimo_track,
          tap_filter: live_set.tap_filter,
          tap_index: live_set.tap_index,
          counter_clear: counter_clear
      };
  assign ctl_foe_ctrl = '{
          coarse_load: seq_outputs.foe_coarse_load,
          fine_enable: seq_outputs.foe_fine_enable,
          loop_reset: seq_outputs.foe_loop_reset
      };
  assign ctl_cpr_ctrl = '{loop_reset: seq_outputs.cpr_loop_reset};
  assign ctl_fsync_ctrl = '{
          search_restart: seq_outputs.fsync_search_restart,
          counter_clear: counter_clear
      };
  assign ctl_llr_ctrl = '{
          frame_locked: seq_outputs.llr_frame_locked,
          counter_clear: counter_clear,
          ring_clear: ring_clear
      };
  assign ctl_mon_ctrl = '{capture_start: capture_start, counter_clear: counter_clear};

endmodule
