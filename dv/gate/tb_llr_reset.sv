// Demapper netlist reset from X

module tb_llr_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(llr_cfg_t)-1:0] ctl_llr_cfg = '0;
  logic [$bits(llr_ctrl_t)-1:0] ctl_llr_ctrl = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] fsync_llr_symbol = '0;
  logic [SymbolsPerBeat-1:0] fsync_llr_mask = '0;
  logic [SymbolsPerBeat-1:0] fsync_llr_pilot = '0;
  logic [Pols*SymbolsPerBeat*2-1:0] fsync_llr_reference = '0;
  logic [$bits(beat_tag_t)-1:0] fsync_llr_tag = '0;

  logic fec_valid;
  logic [SymbolsPerBeat*Pols*4*$bits(llr_t)-1:0] fec_llr;
  logic [SymbolsPerBeat-1:0] fec_mask;
  logic fec_sf_start;
  logic [$bits(mode_t)-1:0] fec_mode;
  llr_status_t status;
  llr_ring_t ring;

  chd_llr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_dp_reset       (1'b0),
      .ctl_dp_commit      (ctl_dp_commit),
      .ctl_llr_cfg        (ctl_llr_cfg),
      .ctl_llr_ctrl       (ctl_llr_ctrl),
      .fsync_llr_valid    (1'b0),
      .fsync_llr_symbol   (fsync_llr_symbol),
      .fsync_llr_mask     (fsync_llr_mask),
      .fsync_llr_pilot    (fsync_llr_pilot),
      .fsync_llr_reference(fsync_llr_reference),
      .fsync_llr_sf_start (1'b0),
      .fsync_llr_tag      (fsync_llr_tag),
      .llr_fec_valid      (fec_valid),
      .llr_fec_llr        (fec_llr),
      .llr_fec_mask       (fec_mask),
      .llr_fec_sf_start   (fec_sf_start),
      .llr_fec_mode       (fec_mode),
      .llr_ctl_status     (status),
      .llr_mimo_ring      (ring)
  );

  // Check the control outputs
  function automatic bit controls_unknown();
    return $isunknown({fec_valid, status, ring});
  endfunction

  // Report the FEC payload
  function automatic void report_unchecked();
    $display("gate: %0d unknown bits in the LLRs, %0d in mask, start and mode",
             $countbits(fec_llr, 'x, 'z), $countbits({fec_mask, fec_sf_start, fec_mode}, 'x, 'z));
  endfunction

  // Clock, reset, checks and watchdog
  `include "tb_reset_check.svh"

endmodule
