// Receiver top level

module chd_top
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int BandBins = 3 * SymbolsPerBeat / 8
) (
    input logic clk,
    input logic rst_n,

    // ADC lanes
    input logic                      adc_valid,
    input adc_sample_t [Samples-1:0] adc_xi,
    input adc_sample_t [Samples-1:0] adc_xq,
    input adc_sample_t [Samples-1:0] adc_yi,
    input adc_sample_t [Samples-1:0] adc_yq,

    // LLR output
    output logic                                      fec_valid,
    output llr_t  [SymbolsPerBeat-1:0][Pols-1:0][3:0] fec_llr,
    output logic  [SymbolsPerBeat-1:0]                fec_data_mask,
    output logic                                      fec_sf_start,
    output mode_t                                     fec_mode,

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

    // AXI4 capture master
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [  3:0] m_axi_awid,
    output logic [ 31:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,

    output logic irq
);

  localparam int P = SymbolsPerBeat;

  // Reset and control
  logic rst_sync_n;
  logic ctl_dp_reset;
  commit_t ctl_dp_commit;

  fe_cfg_t ctl_fe_cfg;
  cdc_cfg_t ctl_cdc_cfg;
  tr_cfg_t ctl_tr_cfg;
  mimo_cfg_t ctl_mimo_cfg;
  foe_cfg_t ctl_foe_cfg;
  cpr_cfg_t ctl_cpr_cfg;
  fsync_cfg_t ctl_fsync_cfg;
  llr_cfg_t ctl_llr_cfg;
  mon_cfg_t ctl_mon_cfg;

  fe_ctrl_t ctl_fe_ctrl;
  cdc_ctrl_t ctl_cdc_ctrl;
  tr_ctrl_t ctl_tr_ctrl;
  mimo_ctrl_t ctl_mimo_ctrl;
  foe_ctrl_t ctl_foe_ctrl;
  cpr_ctrl_t ctl_cpr_ctrl;
  fsync_ctrl_t ctl_fsync_ctrl;
  llr_ctrl_t ctl_llr_ctrl;
  mon_ctrl_t ctl_mon_ctrl;

  fe_status_t fe_ctl_status;
  beat_number_t fe_ctl_in_beat;
  cdc_status_t cdc_ctl_status;
  tr_status_t tr_ctl_status;
  mimo_status_t mimo_ctl_status;
  foe_status_t foe_ctl_status;
  cpr_status_t cpr_ctl_status;
  fsync_status_t fsync_ctl_status;
  llr_status_t llr_ctl_status;
  mon_status_t mon_ctl_status;
  llr_ring_t llr_mimo_ring;

  hist_request_t ctl_mon_hist_request;
  hist_response_t mon_ctl_hist_response;

  // Datapath chain
  adc_sample_t [Lanes-1:0][Samples-1:0] adc_fe_sample;

  logic fe_cdc_valid;
  sample_t [Pols-1:0][Samples-1:0] fe_cdc_sample;
  beat_tag_t fe_cdc_tag;

  logic cdc_tr_valid;
  sample_t [Pols-1:0][Samples:0] cdc_tr_sample;
  slip_t cdc_tr_window;
  beat_tag_t cdc_tr_tag;
  logic cdc_tr_edge_valid;
  spectrum_t [Pols-1:0][BandBins-1:0] cdc_tr_edge_low;
  spectrum_t [Pols-1:0][BandBins-1:0] cdc_tr_edge_high;

  logic tr_cdc_valid;
  tau_t tr_cdc_tau;
  slip_t tr_cdc_slip;

  logic tr_mimo_valid;
  sample_t [Pols-1:0][Samples-1:0] tr_mimo_sample;
  beat_tag_t tr_mimo_tag;

  logic mimo_foe_valid;
  symbol_t [Pols-1:0][P-1:0] mimo_foe_symbol;
  beat_tag_t mimo_foe_tag;

  freq_t foe_cdc_freq;
  logic foe_cpr_valid;
  polar_t [Pols-1:0][P-1:0] foe_cpr_polar;
  beat_tag_t foe_cpr_tag;

  logic cpr_foe_valid;
  logic signed [15:0] cpr_foe_slope;
  logic cpr_fsync_valid;
  symbol_t [Pols-1:0][P-1:0] cpr_fsync_symbol;
  logic [Pols-1:0][P/SubBlockSymbols-1:0] cpr_fsync_marginal;
  beat_tag_t cpr_fsync_tag;

  logic fsync_mimo_singularity;
  logic fsync_llr_valid;
  symbol_t [Pols-1:0][P-1:0] fsync_llr_symbol;
  logic [P-1:0] fsync_llr_mask;
  logic [P-1:0] fsync_llr_pilot;
  logic [Pols-1:0][P-1:0][1:0] fsync_llr_reference;
  logic fsync_llr_sf_start;
  beat_tag_t fsync_llr_tag;

  assign adc_fe_sample[LaneXi] = adc_xi;
  assign adc_fe_sample[LaneXq] = adc_xq;
  assign adc_fe_sample[LaneYi] = adc_yi;
  assign adc_fe_sample[LaneYq] = adc_yq;

  chd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  chd_fe #(
      .SymbolsPerBeat(P)
  ) u_fe (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ctl_dp_reset  (ctl_dp_reset),
      .ctl_dp_commit (ctl_dp_commit),
      .ctl_fe_cfg    (ctl_fe_cfg),
      .ctl_fe_ctrl   (ctl_fe_ctrl),
      .adc_fe_valid  (adc_valid),
      .adc_fe_sample (adc_fe_sample),
      .fe_cdc_valid  (fe_cdc_valid),
      .fe_cdc_sample (fe_cdc_sample),
      .fe_cdc_tag    (fe_cdc_tag),
      .fe_ctl_status (fe_ctl_status),
      .fe_ctl_in_beat(fe_ctl_in_beat)
  );

  chd_cdc #(
      .SymbolsPerBeat(P)
  ) u_cdc (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ctl_dp_reset     (ctl_dp_reset),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_cdc_cfg      (ctl_cdc_cfg),
      .ctl_cdc_ctrl     (ctl_cdc_ctrl),
      .fe_cdc_valid     (fe_cdc_valid),
      .fe_cdc_sample    (fe_cdc_sample),
      .fe_cdc_tag       (fe_cdc_tag),
      .tr_cdc_valid     (tr_cdc_valid),
      .tr_cdc_tau       (tr_cdc_tau),
      .tr_cdc_slip      (tr_cdc_slip),
      .foe_cdc_freq     (foe_cdc_freq),
      .cdc_tr_valid     (cdc_tr_valid),
      .cdc_tr_sample    (cdc_tr_sample),
      .cdc_tr_window    (cdc_tr_window),
      .cdc_tr_tag       (cdc_tr_tag),
      .cdc_tr_edge_valid(cdc_tr_edge_valid),
      .cdc_tr_edge_low  (cdc_tr_edge_low),
      .cdc_tr_edge_high (cdc_tr_edge_high),
      .cdc_ctl_status   (cdc_ctl_status)
  );

  chd_tr #(
      .SymbolsPerBeat(P)
  ) u_tr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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

  chd_mimo #(
      .SymbolsPerBeat(P)
  ) u_mimo (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctl_dp_reset          (ctl_dp_reset),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_mimo_cfg          (ctl_mimo_cfg),
      .ctl_mimo_ctrl         (ctl_mimo_ctrl),
      .llr_mimo_ring         (llr_mimo_ring),
      .tr_mimo_valid         (tr_mimo_valid),
      .tr_mimo_sample        (tr_mimo_sample),
      .tr_mimo_tag           (tr_mimo_tag),
      .fsync_mimo_singularity(fsync_mimo_singularity),
      .mimo_foe_valid        (mimo_foe_valid),
      .mimo_foe_symbol       (mimo_foe_symbol),
      .mimo_foe_tag          (mimo_foe_tag),
      .mimo_ctl_status       (mimo_ctl_status)
  );

  chd_foe #(
      .SymbolsPerBeat(P)
  ) u_foe (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctl_dp_reset   (ctl_dp_reset),
      .ctl_dp_commit  (ctl_dp_commit),
      .ctl_foe_cfg    (ctl_foe_cfg),
      .ctl_foe_ctrl   (ctl_foe_ctrl),
      .mimo_foe_valid (mimo_foe_valid),
      .mimo_foe_symbol(mimo_foe_symbol),
      .mimo_foe_tag   (mimo_foe_tag),
      .cpr_foe_valid  (cpr_foe_valid),
      .cpr_foe_slope  (cpr_foe_slope),
      .foe_cdc_freq   (foe_cdc_freq),
      .foe_cpr_valid  (foe_cpr_valid),
      .foe_cpr_polar  (foe_cpr_polar),
      .foe_cpr_tag    (foe_cpr_tag),
      .foe_ctl_status (foe_ctl_status)
  );

  chd_cpr #(
      .SymbolsPerBeat(P)
  ) u_cpr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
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

  chd_fsync #(
      .SymbolsPerBeat(P)
  ) u_fsync (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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

  chd_llr #(
      .SymbolsPerBeat(P)
  ) u_llr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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
      .llr_fec_valid      (fec_valid),
      .llr_fec_llr        (fec_llr),
      .llr_fec_mask       (fec_data_mask),
      .llr_fec_sf_start   (fec_sf_start),
      .llr_fec_mode       (fec_mode),
      .llr_ctl_status     (llr_ctl_status),
      .llr_mimo_ring      (llr_mimo_ring)
  );

  chd_mon #(
      .SymbolsPerBeat(P)
  ) u_mon (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctl_dp_reset         (ctl_dp_reset),
      .ctl_mon_cfg          (ctl_mon_cfg),
      .ctl_mon_ctrl         (ctl_mon_ctrl),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(mon_ctl_hist_response),
      .adc_mon_valid        (adc_valid),
      .adc_mon_sample       (adc_fe_sample),
      .fe_mon_valid         (fe_cdc_valid),
      .fe_mon_sample        (fe_cdc_sample),
      .tr_mon_valid         (tr_mimo_valid),
      .tr_mon_sample        (tr_mimo_sample),
      .mimo_mon_valid       (mimo_foe_valid),
      .mimo_mon_symbol      (mimo_foe_symbol),
      .cpr_mon_valid        (cpr_fsync_valid),
      .cpr_mon_symbol       (cpr_fsync_symbol),
      .llr_mon_status       (llr_ctl_status),
      .fsync_mon_status     (fsync_ctl_status),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .mon_ctl_status       (mon_ctl_status)
  );

  chd_ctl #(
      .SymbolsPerBeat(P)
  ) u_ctl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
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
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .irq                  (irq),
      .ctl_dp_reset         (ctl_dp_reset),
      .ctl_dp_commit        (ctl_dp_commit),
      .ctl_fe_cfg           (ctl_fe_cfg),
      .ctl_cdc_cfg          (ctl_cdc_cfg),
      .ctl_tr_cfg           (ctl_tr_cfg),
      .ctl_mimo_cfg         (ctl_mimo_cfg),
      .ctl_foe_cfg          (ctl_foe_cfg),
      .ctl_cpr_cfg          (ctl_cpr_cfg),
      .ctl_fsync_cfg        (ctl_fsync_cfg),
      .ctl_llr_cfg          (ctl_llr_cfg),
      .ctl_mon_cfg          (ctl_mon_cfg),
      .ctl_fe_ctrl          (ctl_fe_ctrl),
      .ctl_cdc_ctrl         (ctl_cdc_ctrl),
      .ctl_tr_ctrl          (ctl_tr_ctrl),
      .ctl_mimo_ctrl        (ctl_mimo_ctrl),
      .ctl_foe_ctrl         (ctl_foe_ctrl),
      .ctl_cpr_ctrl         (ctl_cpr_ctrl),
      .ctl_fsync_ctrl       (ctl_fsync_ctrl),
      .ctl_llr_ctrl         (ctl_llr_ctrl),
      .ctl_mon_ctrl         (ctl_mon_ctrl),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(mon_ctl_hist_response),
      .fe_ctl_status        (fe_ctl_status),
      .fe_ctl_in_beat       (fe_ctl_in_beat),
      .cdc_ctl_status       (cdc_ctl_status),
      .tr_ctl_status        (tr_ctl_status),
      .mimo_ctl_status      (mimo_ctl_status),
      .foe_ctl_status       (foe_ctl_status),
      .cpr_ctl_status       (cpr_ctl_status),
      .fsync_ctl_status     (fsync_ctl_status),
      .llr_ctl_status       (llr_ctl_status),
      .llr_ctl_ring         (llr_mimo_ring),
      .mon_ctl_status       (mon_ctl_status)
  );

endmodule
