// DP-16QAM chain at a large negative carrier offset

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    h.run_chain(chd_tb_pkg::PaceEvery);
    h.finish();
  end

endmodule
