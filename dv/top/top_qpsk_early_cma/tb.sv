// Acquisition of a clean DP-QPSK link near the threshold

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;

    // Keep following the steps after the first lock, which may be left again
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.follow_steps(locked);
    h.end_chain();
    h.finish();
  end

endmodule
