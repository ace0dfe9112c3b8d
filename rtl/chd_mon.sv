// Monitor and capture

module chd_mon
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,

    input  mon_cfg_t       ctl_mon_cfg,
    input  mon_ctrl_t      ctl_mon_ctrl,
    input  hist_request_t  ctl_mon_hist_request,
    output hist_response_t mon_ctl_hist_response,

    input logic                                          adc_mon_valid,
    input adc_sample_t   [Lanes-1:0][       Samples-1:0] adc_mon_sample,
    input logic                                          fe_mon_valid,
    input sample_t       [ Pols-1:0][       Samples-1:0] fe_mon_sample,
    input logic                                          tr_mon_valid,
    input sample_t       [ Pols-1:0][       Samples-1:0] tr_mon_sample,
    input logic                                          mimo_mon_valid,
    input symbol_t       [ Pols-1:0][SymbolsPerBeat-1:0] mimo_mon_symbol,
    input logic                                          cpr_mon_valid,
    input symbol_t       [ Pols-1:0][SymbolsPerBeat-1:0] cpr_mon_symbol,
    input llr_status_t                                   llr_mon_status,
    input fsync_status_t                                 fsync_mon_status,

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

    output mon_status_t mon_ctl_status
);

  localparam int AdcWidthBits = Lanes * Samples * AdcWidth;
  localparam int SampleBeatBits = Pols * Samples * 2 * SampleWidth;
  localparam int SymbolBeatBits = Pols * SymbolsPerBeat * 2 * EqWidth;
  localparam int RowWidth = SampleBeatBits;
  localparam int RowWords = RowWidth / 128;
  localparam int WordIndexWidth = $clog2(RowWords + 1);

  // Tap select
  logic tap_valid;
  logic [RowWidth-1:0] tap_data;
  logic [WordIndexWidth-1:0] tap_words;

  always_comb begin
    unique case (ctl_mon_cfg.capture_tap)
      TapAdc: begin
        tap_valid = adc_mon_valid;
        tap_data  = RowWidth'(adc_mon_sample);
        tap_words = WordIndexWidth'(AdcWidthBits / 128);
      end
      TapFe: begin
        tap_valid = fe_mon_valid;
        tap_data  = RowWidth'(fe_mon_sample);
        tap_words = WordIndexWidth'(SampleBeatBits / 128);
      end
      TapTr: begin
        tap_valid = tr_mon_valid;
        tap_data  = RowWidth'(tr_mon_sample);
        tap_words = WordIndexWidth'(SampleBeatBits / 128);
      end
      TapMimo: begin
        tap_valid = mimo_mon_valid;
        tap_data  = RowWidth'(mimo_mon_symbol);
        tap_words = WordIndexWidth'(SymbolBeatBits / 128);
      end
      default: begin
        tap_valid = cpr_mon_valid;
        tap_data  = RowWidth'(cpr_mon_symbol);
        tap_words = WordIndexWidth'(SymbolBeatBits / 128);
      end
    endcase
  end

  chd_mon_capture #(
      .RowWidth(RowWidth)
  ) u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_dp_reset   (ctl_dp_reset),
      .capture_start  (ctl_mon_ctrl.capture_start),
      .capture_beats  (ctl_mon_cfg.capture_beats),
      .capture_address(ctl_mon_cfg.capture_address[31:4]),
      .tap_words      (tap_words),
      .tap_valid      (tap_valid),
      .tap_data       (tap_data),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bresp    (m_axi_bresp),
      .capture_busy   (mon_ctl_status.capture_busy),
      .capture_done   (mon_ctl_status.capture_done),
      .capture_error  (mon_ctl_status.capture_error)
  );

  // Fix the burst attributes
  assign m_axi_awid = '0;
  assign m_axi_awsize = 3'b100;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  chd_mon_hist #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_hist (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_reset         (ctl_dp_reset),
      .hist_enable          (ctl_mon_cfg.hist_enable),
      .hist_freeze          (ctl_mon_cfg.hist_freeze),
      .hist_source          (ctl_mon_cfg.hist_source),
      .mimo_mon_valid       (mimo_mon_valid),
      .mimo_mon_symbol      (mimo_mon_symbol),
      .cpr_mon_valid        (cpr_mon_valid),
      .cpr_mon_symbol       (cpr_mon_symbol),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(mon_ctl_hist_response)
  );

  chd_mon_snr u_snr (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_dp_reset  (ctl_dp_reset),
      .noise_valid   (llr_mon_status.noise_valid),
      .noise_variance(llr_mon_status.noise_variance),
      .snr_db_q8     (mon_ctl_status.snr_db_q8)
  );

  // Measure the input SNR
  logic band_total_valid;
  logic [31:0] band_power_total;
  logic [31:0] band_noise_total;

  chd_mon_band #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_band (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_dp_reset  (ctl_dp_reset),
      .adc_mon_valid (adc_mon_valid),
      .adc_mon_sample(adc_mon_sample),
      .total_valid   (band_total_valid),
      .power_total   (band_power_total),
      .noise_total   (band_noise_total)
  );

  chd_mon_ratio_db u_ratio_db (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_dp_reset(ctl_dp_reset),
      .total_valid (band_total_valid),
      .power_total (band_power_total),
      .noise_total (band_noise_total),
      .snr_db_q8   (mon_ctl_status.input_snr_db_q8)
  );

  assign mon_ctl_status.pilot_bit_errors = fsync_mon_status.pilot_error_count;

  // Sink unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid, ctl_mon_ctrl.counter_clear, fsync_mon_status};

endmodule
