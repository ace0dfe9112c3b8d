// DP-QPSK chain at 100.0 ppm clock offset and 87 % beat duty

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    h.start_chain(chd_tb_pkg::PaceDuty, locked);
    h.end_chain();
    h.note_register("tr_slip_count", h.RegTrSlipCount);
    h.note_register("tr_overflow_count", h.RegTrOverflowCount);
    h.finish();
  end

endmodule
