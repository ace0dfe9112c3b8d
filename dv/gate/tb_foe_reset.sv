// Frequency offset netlist reset from X

module tb_foe_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(foe_cfg_t)-1:0] ctl_foe_cfg = '0;
  logic [$bits(foe_ctrl_t)-1:0] ctl_foe_ctrl = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] mimo_foe_symbol = '0;
  logic [$bits(beat_tag_t)-1:0] mimo_foe_tag = '0;
  logic [15:0] cpr_foe_slope = '0;

  freq_t cdc_freq;
  logic cpr_valid;
  logic [Pols*SymbolsPerBeat*$bits(polar_t)-1:0] cpr_polar;
  beat_tag_t cpr_tag;
  foe_status_t status;

  chd_foe dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_dp_reset   (1'b0),
      .ctl_dp_commit  (ctl_dp_commit),
      .ctl_foe_cfg    (ctl_foe_cfg),
      .ctl_foe_ctrl   (ctl_foe_ctrl),
      .mimo_foe_valid (1'b0),
      .mimo_foe_symbol(mimo_foe_symbol),
      .mimo_foe_tag   (mimo_foe_tag),
      .cpr_foe_valid  (1'b0),
      .cpr_foe_slope  (cpr_foe_slope),
      .foe_cdc_freq   (cdc_freq),
      .foe_cpr_valid  (cpr_valid),
      .foe_cpr_polar  (cpr_polar),
      .foe_cpr_tag    (cpr_tag),
      .foe_ctl_status (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({cdc_freq, cpr_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits in the polar symbols and %0d in the tag",
             $countbits(cpr_polar, 'x, 'z), $countbits(cpr_tag, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
