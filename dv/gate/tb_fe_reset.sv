// Front end netlist reset from X

module tb_fe_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(fe_cfg_t)-1:0] ctl_fe_cfg = '0;
  logic [$bits(fe_ctrl_t)-1:0] ctl_fe_ctrl = '0;
  logic [Lanes*Samples*$bits(adc_sample_t)-1:0] adc_fe_sample = '0;

  logic cdc_valid;
  logic [Pols*Samples*$bits(sample_t)-1:0] cdc_sample;
  beat_tag_t cdc_tag;
  fe_status_t status;

  chd_fe dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (1'b0),
      .ctl_dp_commit(ctl_dp_commit),
      .ctl_fe_cfg   (ctl_fe_cfg),
      .ctl_fe_ctrl  (ctl_fe_ctrl),
      .adc_fe_valid (1'b0),
      .adc_fe_sample(adc_fe_sample),
      .fe_cdc_valid (cdc_valid),
      .fe_cdc_sample(cdc_sample),
      .fe_cdc_tag   (cdc_tag),
      .fe_ctl_status(status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({cdc_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits in the samples and %0d in the tag",
             $countbits(cdc_sample, 'x, 'z), $countbits(cdc_tag, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
