// Phase-noise bursts

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int PollCycles = 64;

  initial begin
    bit locked;
    logic [31:0] status;
    logic [31:0] slips;
    logic [31:0] slips_seen;
    int superframes_seen;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.note("lock_cycle", h.cycle);
    h.read(h.RegFsyncSlipCount, slips_seen);
    h.note("fsync_slip_count_at_lock", longint'(slips_seen));
    h.read(h.RegFsyncStatus, status);
    $display("[%0d] FSYNC_STATUS %h at lock", h.cycle, status);

    // Note every change of the slip count
    superframes_seen = h.u_llr.superframes;
    while (locked && !h.u_adc.file_ended) begin
      repeat (PollCycles) @(posedge h.clk);
      h.read(h.RegFsyncSlipCount, slips);
      if (slips != slips_seen) begin
        slips_seen = slips;
        h.note("fsync_slip_seen", longint'(slips));
        h.note("fsync_slip_cycle", h.cycle);
      end
      if (h.u_llr.superframes != superframes_seen) begin
        superframes_seen = h.u_llr.superframes;
        h.read(h.RegFsyncStatus, status);
        $display("[%0d] superframe %0d received, FSYNC_SLIP_COUNT %0d, FSYNC_STATUS %h", h.cycle,
                 superframes_seen, slips, status);
      end
    end

    h.end_chain();
    h.note_register("fsync_slip_count", h.RegFsyncSlipCount);
    h.note_register("irq_status", h.RegIrqStatus);
    h.finish();
  end

endmodule
