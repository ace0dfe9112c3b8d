// Loss of signal in the middle of a superframe and its return

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] status, irq;
    int llr_beats;
    int relock_beats;

    relock_beats = int'(h.setting("relock_beats", 5000));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Wait for the loss
      do begin
        repeat (16) @(posedge h.clk);
        h.read(h.RegStatus, status);
      end while (!status[3] && !h.u_adc.file_ended);
      h.check(status[3], "STATUS.signal_lost never set");
      h.note("signal_lost_cycle", h.cycle);
      $display("[%0d] signal lost after %0d ADC beats, STATUS %h", h.cycle, h.u_adc.beats_played,
               status);
      h.check(!status[2], $sformatf("frame_locked with the signal lost, STATUS %h", status));
      h.read(h.RegIrqStatus, irq);
      h.check(irq[2], $sformatf("IRQ_STATUS %h without loss_of_signal", irq));

      // Wait for return, port idle
      llr_beats = h.u_llr.beats;
      do begin
        repeat (16) @(posedge h.clk);
        h.read(h.RegStatus, status);
      end while (status[3] && !h.u_adc.file_ended);
      h.check(!status[3], "STATUS.signal_lost still set at the end of the file");
      h.check(h.u_llr.beats == llr_beats,
              $sformatf("%0d LLR beats while the signal was lost", h.u_llr.beats - llr_beats));
      h.note("signal_back_cycle", h.cycle);
      $display("[%0d] signal back after %0d ADC beats", h.cycle, h.u_adc.beats_played);

      // Lock again
      h.wait_lock(h.u_adc.beats_played + relock_beats, locked);
      h.check(locked, $sformatf("no frame lock within %0d ADC beats of the return",
                                relock_beats));
      if (locked) $display("[%0d] frame lock again", h.cycle);
    end
    h.end_chain();
    h.finish();
  end

endmodule
