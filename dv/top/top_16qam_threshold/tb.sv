// DP-16QAM chain near the threshold SNR, a beat every cycle

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    h.run_chain(chd_tb_pkg::PaceEvery);
    h.finish();
  end

endmodule
