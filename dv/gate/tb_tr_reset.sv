// Timing recovery netlist reset from X

module tb_tr_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int BandBins = 3 * SymbolsPerBeat / 8;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(commit_t)-1:0] ctl_dp_commit = '0;
  logic [$bits(tr_cfg_t)-1:0] ctl_tr_cfg = '0;
  logic [$bits(tr_ctrl_t)-1:0] ctl_tr_ctrl = '0;
  logic [Pols*(Samples+1)*$bits(sample_t)-1:0] cdc_tr_sample = '0;
  logic [$bits(slip_t)-1:0] cdc_tr_window = '0;
  logic [$bits(beat_tag_t)-1:0] cdc_tr_tag = '0;
  logic [Pols*BandBins*$bits(spectrum_t)-1:0] cdc_tr_edge_low = '0;
  logic [Pols*BandBins*$bits(spectrum_t)-1:0] cdc_tr_edge_high = '0;

  logic cdc_valid;
  logic [$bits(tau_t)-1:0] cdc_tau;
  logic [$bits(slip_t)-1:0] cdc_slip;
  logic mimo_valid;
  logic [Pols*Samples*$bits(sample_t)-1:0] mimo_sample;
  beat_tag_t mimo_tag;
  tr_status_t status;

  chd_tr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_reset     (1'b0),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_tr_cfg       (ctl_tr_cfg),
      .ctl_tr_ctrl      (ctl_tr_ctrl),
      .cdc_tr_valid     (1'b0),
      .cdc_tr_sample    (cdc_tr_sample),
      .cdc_tr_window    (cdc_tr_window),
      .cdc_tr_tag       (cdc_tr_tag),
      .cdc_tr_edge_valid(1'b0),
      .cdc_tr_edge_low  (cdc_tr_edge_low),
      .cdc_tr_edge_high (cdc_tr_edge_high),
      .tr_cdc_valid     (cdc_valid),
      .tr_cdc_tau       (cdc_tau),
      .tr_cdc_slip      (cdc_slip),
      .tr_mimo_valid    (mimo_valid),
      .tr_mimo_sample   (mimo_sample),
      .tr_mimo_tag      (mimo_tag),
      .tr_ctl_status    (status)
  );

  always #1 clk = ~clk;

  // Outputs read without a valid beside them
  function automatic bit controls_unknown();
    return $isunknown({cdc_valid, mimo_valid, status});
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
               cycle, cdc_valid, mimo_valid, status);
      end
    end

    // Report what travels beside a valid
    $display("gate: %0d unknown bits in tau and slip, %0d in the samples, %0d in the tag",
             $countbits({cdc_tau, cdc_slip}, 'x, 'z), $countbits(mimo_sample, 'x, 'z),
             $countbits(mimo_tag, 'x, 'z));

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
