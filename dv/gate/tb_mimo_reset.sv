// Equalizer netlist reset from X

module tb_mimo_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(mimo_cfg_t)-1:0] ctl_mimo_cfg = '0;
  logic [$bits(mimo_ctrl_t)-1:0] ctl_mimo_ctrl = '0;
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
      .tr_mimo_valid         (1'b0),
      .tr_mimo_sample        (tr_mimo_sample),
      .tr_mimo_tag           (tr_mimo_tag),
      .fsync_mimo_singularity(1'b0),
      .mimo_foe_valid        (foe_valid),
      .mimo_foe_symbol       (foe_symbol),
      .mimo_foe_tag          (foe_tag),
      .mimo_ctl_status       (status)
  );

  always #1 clk = ~clk;

  // Outputs read without a valid beside them
  function automatic bit controls_unknown();
    return $isunknown({foe_valid, status});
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
               foe_valid, status);
      end
    end

    // Report the beat payload, which counts only beside its valid
    $display("gate: %0d unknown bits in the symbols and %0d in the tag",
             $countbits(foe_symbol, 'x, 'z), $countbits(foe_tag, 'x, 'z));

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
