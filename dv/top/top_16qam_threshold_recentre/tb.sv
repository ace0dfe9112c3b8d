// DP-16QAM chain to a few superframes after lock, a beat every cycle

module tb #(
    parameter int SymbolsPerBeat = 16
);

  // The re-centre comes before lock, so this only has to fill end_chain's two superframes
  localparam int SuperframesAfterLock = 2;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;

    // Read the re-centre at lock and again before the file is cut
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      h.note_recentre("lock");
      h.wait_superframes(SuperframesAfterLock);
    end
    h.u_adc.cut_file();
    h.end_chain();
    h.note_recentre("end");
    h.finish();
  end

endmodule
