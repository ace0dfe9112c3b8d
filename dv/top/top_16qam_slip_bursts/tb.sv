// Phase-noise bursts

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] status;
    logic [31:0] slips;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.note_register("fsync_slip_count_at_lock", h.RegFsyncSlipCount);
    h.read(h.RegFsyncStatus, status);
    $display("[%0d] FSYNC_STATUS %h at lock", h.cycle, status);

    // Log slips each superframe
    while (locked && !h.u_adc.file_ended) begin
      h.wait_superframes(1);
      h.read(h.RegFsyncSlipCount, slips);
      h.read(h.RegFsyncStatus, status);
      $display("[%0d] superframe %0d received, FSYNC_SLIP_COUNT %0d, FSYNC_STATUS %h", h.cycle,
               h.u_llr.superframes, slips, status);
    end

    h.end_chain();
    h.note_register("fsync_slip_count", h.RegFsyncSlipCount);
    h.note_register("irq_status", h.RegIrqStatus);
    h.finish();
  end

endmodule
