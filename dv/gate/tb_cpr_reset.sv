// Carrier recovery netlist reset from X

module tb_cpr_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(cpr_cfg_t)-1:0] ctl_cpr_cfg = '0;
  logic [$bits(cpr_ctrl_t)-1:0] ctl_cpr_ctrl = '0;
  logic [Pols*SymbolsPerBeat*$bits(polar_t)-1:0] foe_cpr_polar = '0;
  logic [$bits(beat_tag_t)-1:0] foe_cpr_tag = '0;

  logic foe_valid;
  logic [15:0] foe_slope;
  logic fsync_valid;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] fsync_symbol;
  beat_tag_t fsync_tag;
  cpr_status_t status;

  chd_cpr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_dp_reset    (1'b0),
      .ctl_dp_commit   (ctl_dp_commit),
      .ctl_cpr_cfg     (ctl_cpr_cfg),
      .ctl_cpr_ctrl    (ctl_cpr_ctrl),
      .foe_cpr_valid   (1'b0),
      .foe_cpr_polar   (foe_cpr_polar),
      .foe_cpr_tag     (foe_cpr_tag),
      .cpr_foe_valid   (foe_valid),
      .cpr_foe_slope   (foe_slope),
      .cpr_fsync_valid (fsync_valid),
      .cpr_fsync_symbol(fsync_symbol),
      .cpr_fsync_tag   (fsync_tag),
      .cpr_ctl_status  (status)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({foe_valid, fsync_valid, status});
  endfunction

  // Report the beat payload
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits in the slope, %0d in the symbols, %0d in the tag",
             $countbits(foe_slope, 'x, 'z), $countbits(fsync_symbol, 'x, 'z), $countbits(fsync_tag,
                                                                                         'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
