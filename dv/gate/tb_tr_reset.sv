// Timing recovery netlist reset from X

module tb_tr_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int BandBins = 3 * SymbolsPerBeat / 8;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(tr_cfg_t)-1:0] ctl_tr_cfg = '0;
  logic [$bits(tr_ctrl_t)-1:0] ctl_tr_ctrl = '0;
  logic [Pols*(Samples+1)*$bits(sample_t)-1:0] cdc_tr_sample = '0;
  logic [$bits(slip_t)-1:0] cdc_tr_window = '0;
  logic [$bits(beat_tag_t)-1:0] cdc_tr_tag = '0;
  logic [Pols*BandBins*$bits(spectrum_t)-1:0] cdc_tr_edge_low = '0;
  logic [Pols*BandBins*$bits(spectrum_t)-1:0] cdc_tr_edge_high = '0;

  logic cdc_valid;
  logic [$bits(tau_t)-1:0] cdc_tau;
  logic [$bits(slip_t)-1:0] cdc_slip;
  logic mimo_valid;
  logic [Pols*Samples*$bits(sample_t)-1:0] mimo_sample;
  beat_tag_t mimo_tag;
  tr_status_t status;

  chd_tr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_reset     (1'b0),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_tr_cfg       (ctl_tr_cfg),
      .ctl_tr_ctrl      (ctl_tr_ctrl),
      .cdc_tr_valid     (1'b0),
      .cdc_tr_sample    (cdc_tr_sample),
      .cdc_tr_window    (cdc_tr_window),
      .cdc_tr_tag       (cdc_tr_tag),
      .cdc_tr_edge_valid(1'b0),
      .cdc_tr_edge_low  (cdc_tr_edge_low),
      .cdc_tr_edge_high (cdc_tr_edge_high),
      .tr_cdc_valid     (cdc_valid),
      .tr_cdc_tau       (cdc_tau),
      .tr_cdc_slip      (cdc_slip),
      .tr_mimo_valid    (mimo_valid),
      .tr_mimo_sample   (mimo_sample),
      .tr_mimo_tag      (mimo_tag),
      .tr_ctl_status    (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({cdc_valid, mimo_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits in tau and slip, %0d in the samples, %0d in the tag",
             $countbits({cdc_tau, cdc_slip}, 'x, 'z), $countbits(mimo_sample, 'x, 'z),
             $countbits(mimo_tag, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
