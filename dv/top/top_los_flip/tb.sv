// Loss of signal and its return with the carrier offset's sign flipped

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  `include "../common/signal_loss.svh"

  initial begin
    bit locked;
    logic [31:0] status, centre;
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
      poll_signal_lost(1'b1, status);
      h.check(status[3], "STATUS.signal_lost never set");
      check_signal_lost(status);

      // Wait for return, port idle
      llr_beats = h.u_llr.beats;
      poll_signal_lost(1'b0, status);
      check_signal_back(status, llr_beats);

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
