// Frequency offset netlist reset from X

module tb_foe_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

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

  always #1 clk = ~clk;

  // Outputs read without a valid beside them, the offset to the compensator among them
  function automatic bit controls_unknown();
    return $isunknown({cdc_freq, cpr_valid, status});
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
        $error(
            "gate: control output unknown %0d cycles after reset: offset %b, valid %b, status %b",
            cycle, cdc_freq, cpr_valid, status);
      end
    end

    // Report the beat payload, which counts only beside its valid
    $display("gate: %0d unknown bits in the polar symbols and %0d in the tag",
             $countbits(cpr_polar, 'x, 'z), $countbits(cpr_tag, 'x, 'z));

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
