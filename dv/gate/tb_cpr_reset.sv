// Carrier recovery netlist reset from X

module tb_cpr_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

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

  always #1 clk = ~clk;

  // Outputs read without a valid beside them
  function automatic bit controls_unknown();
    return $isunknown({foe_valid, fsync_valid, status});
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
        $error("gate: control output unknown %0d cycles after reset: valid %b %b, status %b",
               cycle, foe_valid, fsync_valid, status);
      end
    end

    // Report what travels beside a valid
    $display("gate: %0d unknown bits in the slope, %0d in the symbols, %0d in the tag",
             $countbits(foe_slope, 'x, 'z), $countbits(fsync_symbol, 'x, 'z), $countbits(fsync_tag,
                                                                                         'x, 'z));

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
