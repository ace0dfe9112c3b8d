// Frame synchronizer netlist reset from X

module tb_fsync_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(fsync_cfg_t)-1:0] ctl_fsync_cfg = '0;
  logic [$bits(fsync_ctrl_t)-1:0] ctl_fsync_ctrl = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] cpr_fsync_symbol = '0;
  logic [$bits(beat_tag_t)-1:0] cpr_fsync_tag = '0;

  logic mimo_singularity;
  logic llr_valid;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] llr_symbol;
  logic [SymbolsPerBeat-1:0] llr_mask;
  logic [SymbolsPerBeat-1:0] llr_pilot;
  logic [Pols*SymbolsPerBeat*2-1:0] llr_reference;
  logic llr_sf_start;
  beat_tag_t llr_tag;
  fsync_status_t status;

  chd_fsync dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (1'b0),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_fsync_cfg         (ctl_fsync_cfg),
      .ctl_fsync_ctrl        (ctl_fsync_ctrl),
      .cpr_fsync_valid       (1'b0),
      .cpr_fsync_symbol      (cpr_fsync_symbol),
      .cpr_fsync_tag         (cpr_fsync_tag),
      .fsync_mimo_singularity(mimo_singularity),
      .fsync_llr_valid       (llr_valid),
      .fsync_llr_symbol      (llr_symbol),
      .fsync_llr_mask        (llr_mask),
      .fsync_llr_pilot       (llr_pilot),
      .fsync_llr_reference   (llr_reference),
      .fsync_llr_sf_start    (llr_sf_start),
      .fsync_llr_tag         (llr_tag),
      .fsync_ctl_status      (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({mimo_singularity, llr_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display(
        "gate: %0d unknown bits in the symbols, %0d in mask, pilot and reference, %0d in start and tag",
        $countbits(llr_symbol, 'x, 'z), $countbits({llr_mask, llr_pilot, llr_reference}, 'x, 'z),
        $countbits({llr_sf_start, llr_tag}, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
