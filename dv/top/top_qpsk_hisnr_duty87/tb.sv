// DP-QPSK chain with fixed dispersion at 20 dB Es/N0, beats at 87 % duty

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    h.run_chain(chd_tb_pkg::PaceDuty);
    h.finish();
  end

endmodule
