// Acquisition with the same data on both polarizations

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] count;

    // Follow the steps and the re-seeds to the end of the file
    h.watch_equalizer = 1;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.follow_steps(locked);
    h.end_chain();

    // Note the re-seeds at the end
    h.read(h.RegMimoSingularityCount, count);
    $display("[%0d] MIMO_SINGULARITY_COUNT %0d at the end", h.cycle, count[15:0]);
    h.note("singularity_count_at_end", count[15:0]);
    h.finish();
  end

endmodule
