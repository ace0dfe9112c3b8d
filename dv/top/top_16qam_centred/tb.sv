// DP-16QAM chain with band centring, a beat every cycle

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;

    // Read the re-centre at lock and at the end
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) h.note_recentre("lock");
    h.end_chain();
    h.note_recentre("end");
    h.finish();
  end

endmodule
