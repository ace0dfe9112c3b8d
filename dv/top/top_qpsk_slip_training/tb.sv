// Timing slips at full rate with the frame lock held

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] status;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.end_chain();
    h.read(h.RegStatus, status);
    h.check(status[2], $sformatf("frame lock lost by the end, STATUS %h", status));
    h.expect_read(h.RegFsyncSlipCount, 32'hFFFF, 32'h0, "FSYNC_SLIP_COUNT");
    h.expect_read(h.RegFsyncPilotErrors, 32'hFFFF, 32'h0, "FSYNC_PILOT_ERROR_COUNT");
    h.note_register("tr_slip_count", h.RegTrSlipCount);
    h.note_register("tr_overflow_count", h.RegTrOverflowCount);
    h.finish();
  end

endmodule
