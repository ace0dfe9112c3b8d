// Reset check shared by the unit testbenches

localparam int ResetCycles = 8;
localparam int CheckCycles = 64;

int   errors = 0;

always #1 clk = ~clk;

initial begin
  // Reset from an unknown state
  rst_n = 1'bx;
  repeat (2) @(negedge clk);
  $display("gate: reset asserted for %0d cycles from an unknown state", ResetCycles);
  rst_n = 1'b0;
  repeat (ResetCycles) @(negedge clk);
  rst_n = 1'b1;
  $display("gate: reset released, checking control outputs for %0d cycles", CheckCycles);

  // Check the control outputs every cycle
  for (int cycle = 0; cycle < CheckCycles; cycle++) begin
    @(negedge clk);
    if (controls_unknown()) begin
      errors++;
      $error("gate: control output unknown %0d cycles after reset", cycle);
    end
  end

  // Report the outputs that are not checked, then give the verdict
  report_unchecked();
  if (errors == 0) $display("gate: PASS, every control output known after reset");
  else $fatal(1, "gate: FAIL, %0d cycles with an unknown control output", errors);
  $finish;
end

// Cycle watchdog
initial begin
  repeat (ResetCycles + CheckCycles + 100) @(posedge clk);
  $fatal(1, "gate: watchdog expired");
end
