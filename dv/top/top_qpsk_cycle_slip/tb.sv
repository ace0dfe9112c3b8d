// Forced cycle slips from carrier phase jumps

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.end_chain();
    h.note_register("fsync_slip_count", h.RegFsyncSlipCount);
    h.note_register("irq_status", h.RegIrqStatus);
    h.finish();
  end

endmodule
