// Front end netlist reset from X

module tb_fe_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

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

  always #1 clk = ~clk;

  // Outputs read without a valid beside them
  function automatic bit controls_unknown();
    return $isunknown({cdc_valid, status});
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
               cdc_valid, status);
      end
    end

    // Report the beat payload, which counts only beside its valid
    $display("gate: %0d unknown bits in the samples and %0d in the tag",
             $countbits(cdc_sample, 'x, 'z), $countbits(cdc_tag, 'x, 'z));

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
