// Demapper netlist reset from X

module tb_llr_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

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
      .llr_ctl_status     (status)
  );

  always #1 clk = ~clk;

  // The FEC port counts only beside its valid, so only the valid and the status are control
  function automatic bit controls_unknown();
    return $isunknown({fec_valid, status});
  endfunction

  int errors = 0;

  initial begin
    rst_n = 1'bx;
    repeat (2) @(negedge clk);
    $display("gate: reset asserted for %0d cycles from an unknown state", ResetCycles);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    $display("gate: reset released, checking control outputs for %0d cycles", CheckCycles);

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if (controls_unknown()) begin
        errors++;
        $error("gate: control output unknown %0d cycles after reset: valid %b, status %b", cycle,
               fec_valid, status);
      end
    end

    // Report the FEC payload
    $display("gate: %0d unknown bits in the LLRs, %0d in mask, start and mode",
             $countbits(fec_llr, 'x, 'z), $countbits({fec_mask, fec_sf_start, fec_mode}, 'x, 'z));

    if (errors == 0) $display("gate: PASS, every control output known after reset");
    else $fatal(1, "gate: FAIL, %0d cycles with an unknown control output", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (ResetCycles + CheckCycles + 100) @(posedge clk);
    $fatal(1, "gate: watchdog expired");
  end

endmodule
