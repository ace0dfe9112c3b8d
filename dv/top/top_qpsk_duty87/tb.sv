// DP-QPSK chain with fixed dispersion, beats at 87 % duty

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    h.run_chain(chd_tb_pkg::PaceDuty);
    h.finish();
  end

endmodule
