// Dispersion compensator netlist reset from X

module tb_cdc_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int BandBins = 3 * SymbolsPerBeat / 8;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(cdc_cfg_t)-1:0] ctl_cdc_cfg = '0;
  logic [$bits(cdc_ctrl_t)-1:0] ctl_cdc_ctrl = '0;
  logic [Pols*Samples*$bits(sample_t)-1:0] fe_cdc_sample = '0;
  logic [$bits(beat_tag_t)-1:0] fe_cdc_tag = '0;
  logic [$bits(tau_t)-1:0] tr_cdc_tau = '0;
  logic [$bits(slip_t)-1:0] tr_cdc_slip = '0;
  logic [$bits(freq_t)-1:0] foe_cdc_freq = '0;

  logic tr_valid;
  logic [Pols*(Samples+1)*$bits(sample_t)-1:0] tr_sample;
  logic [$bits(slip_t)-1:0] tr_window;
  beat_tag_t tr_tag;
  logic edge_valid;
  logic [Pols*BandBins*$bits(spectrum_t)-1:0] edge_low;
  logic [Pols*BandBins*$bits(spectrum_t)-1:0] edge_high;
  cdc_status_t status;

  chd_cdc dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_reset     (1'b0),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_cdc_cfg      (ctl_cdc_cfg),
      .ctl_cdc_ctrl     (ctl_cdc_ctrl),
      .fe_cdc_valid     (1'b0),
      .fe_cdc_sample    (fe_cdc_sample),
      .fe_cdc_tag       (fe_cdc_tag),
      .tr_cdc_valid     (1'b0),
      .tr_cdc_tau       (tr_cdc_tau),
      .tr_cdc_slip      (tr_cdc_slip),
      .foe_cdc_freq     (foe_cdc_freq),
      .cdc_tr_valid     (tr_valid),
      .cdc_tr_sample    (tr_sample),
      .cdc_tr_window    (tr_window),
      .cdc_tr_tag       (tr_tag),
      .cdc_tr_edge_valid(edge_valid),
      .cdc_tr_edge_low  (edge_low),
      .cdc_tr_edge_high (edge_high),
      .cdc_ctl_status   (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({tr_valid, edge_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display(
        "gate: %0d unknown bits in the samples, %0d in the window and tag, %0d in the band edges",
        $countbits(tr_sample, 'x, 'z), $countbits({tr_window, tr_tag}, 'x, 'z),
        $countbits({edge_low, edge_high}, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
