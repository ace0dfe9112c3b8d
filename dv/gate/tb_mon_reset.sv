// Monitor netlist reset from X

module tb_mon_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(mon_cfg_t)-1:0] ctl_mon_cfg = '0;
  logic [$bits(mon_ctrl_t)-1:0] ctl_mon_ctrl = '0;
  logic [$bits(hist_request_t)-1:0] ctl_mon_hist_request = '0;
  logic [Lanes*Samples*$bits(adc_sample_t)-1:0] adc_mon_sample = '0;
  logic [Pols*Samples*$bits(sample_t)-1:0] fe_mon_sample = '0;
  logic [Pols*Samples*$bits(sample_t)-1:0] tr_mon_sample = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] mimo_mon_symbol = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] cpr_mon_symbol = '0;
  logic [$bits(llr_status_t)-1:0] llr_mon_status = '0;
  logic [$bits(fsync_status_t)-1:0] fsync_mon_status = '0;

  hist_response_t hist_response;
  mon_status_t status;
  logic awvalid, wvalid, wlast, bready;
  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;

  chd_mon dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_reset         (1'b0),
      .ctl_mon_cfg          (ctl_mon_cfg),
      .ctl_mon_ctrl         (ctl_mon_ctrl),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(hist_response),
      .adc_mon_valid        (1'b0),
      .adc_mon_sample       (adc_mon_sample),
      .fe_mon_valid         (1'b0),
      .fe_mon_sample        (fe_mon_sample),
      .tr_mon_valid         (1'b0),
      .tr_mon_sample        (tr_mon_sample),
      .mimo_mon_valid       (1'b0),
      .mimo_mon_symbol      (mimo_mon_symbol),
      .cpr_mon_valid        (1'b0),
      .cpr_mon_symbol       (cpr_mon_symbol),
      .llr_mon_status       (llr_mon_status),
      .fsync_mon_status     (fsync_mon_status),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (1'b0),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (1'b0),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_bvalid         (1'b0),
      .m_axi_bready         (bready),
      .m_axi_bid            (4'd0),
      .m_axi_bresp          (2'd0),
      .mon_ctl_status       (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({awvalid, wvalid, wlast, bready, hist_response.valid, status.capture_busy,
                       status.capture_done, status.capture_error, awid, awlen, awsize, awburst,
                       wstrb});
  endfunction

  // Report the data outputs only. They can stay unknown until written.
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits on the write data and address, which carry no control",
             $countbits({wdata, awaddr}, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
