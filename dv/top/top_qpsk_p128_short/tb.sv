// Short DP-QPSK chain run at 128 symbols per beat

module tb #(
    parameter int SymbolsPerBeat = 128
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    h.run_chain(chd_tb_pkg::PaceEvery);
    h.finish();
  end

endmodule
