// Equalizer netlist reset from X

module tb_mimo_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(mimo_cfg_t)-1:0] ctl_mimo_cfg = '0;
  logic [$bits(mimo_ctrl_t)-1:0] ctl_mimo_ctrl = '0;
  logic [$bits(llr_ring_t)-1:0] llr_mimo_ring = '0;
  logic [Pols*Samples*$bits(sample_t)-1:0] tr_mimo_sample = '0;
  logic [$bits(beat_tag_t)-1:0] tr_mimo_tag = '0;

  logic foe_valid;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] foe_symbol;
  beat_tag_t foe_tag;
  mimo_status_t status;

  chd_mimo dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (1'b0),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_mimo_cfg          (ctl_mimo_cfg),
      .ctl_mimo_ctrl         (ctl_mimo_ctrl),
      .llr_mimo_ring         (llr_mimo_ring),
      .tr_mimo_valid         (1'b0),
      .tr_mimo_sample        (tr_mimo_sample),
      .tr_mimo_tag           (tr_mimo_tag),
      .fsync_mimo_singularity(1'b0),
      .mimo_foe_valid        (foe_valid),
      .mimo_foe_symbol       (foe_symbol),
      .mimo_foe_tag          (foe_tag),
      .mimo_ctl_status       (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({foe_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits in the symbols and %0d in the tag",
             $countbits(foe_symbol, 'x, 'z), $countbits(foe_tag, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
