// Loss of signal and its return with the carrier offset's sign flipped

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] status, irq, centre;
    int llr_beats;
    int relock_beats;

    relock_beats = int'(h.setting("relock_beats", 5000));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Note the centre
      h.read(h.RegCdcCentre, centre);
      h.note("centre_first", int'($signed(centre[7:0])));
      $display("[%0d] centre at bin %0d, search stopped %0d", h.cycle, $signed(centre[7:0]),
               centre[8]);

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
      h.check(h.u_llr.beats == llr_beats, $sformatf(
              "%0d LLR beats while the signal was lost", h.u_llr.beats - llr_beats));
      h.note("signal_back_cycle", h.cycle);
      $display("[%0d] signal back after %0d ADC beats", h.cycle, h.u_adc.beats_played);

      // Check the centring restart
      do begin
        @(posedge h.clk);
        h.read(h.RegStatus, status);
      end while (status[6:4] == 3'd0 && !h.u_adc.file_ended);
      h.note("return_step", int'(status[6:4]));
      $display("[%0d] step %0d after the return", h.cycle, status[6:4]);

      // Lock again
      h.wait_lock(h.u_adc.beats_played + relock_beats, locked);
      h.check(locked, $sformatf("no frame lock within %0d ADC beats of the return", relock_beats));
      if (locked) begin
        h.read(h.RegCdcCentre, centre);
        h.note("centre_return", int'($signed(centre[7:0])));
        $display("[%0d] frame lock again, centre at bin %0d", h.cycle, $signed(centre[7:0]));
      end
    end
    h.end_chain();
    h.finish();
  end

endmodule
