// Gearbox overflow at full rate

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  `include "../common/gearbox_overflow.svh"

  initial begin
    run_overflows(1'b0);
  end

endmodule
