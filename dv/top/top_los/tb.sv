// Loss of signal in the middle of a superframe and its return

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  `include "../common/signal_loss.svh"

  initial begin
    bit locked;
    logic [31:0] status;
    int llr_beats;
    int relock_beats;

    relock_beats = int'(h.setting("relock_beats", 5000));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Wait for the loss
      poll_signal_lost(1'b1, status);
      h.check(status[3], "STATUS.signal_lost never set");
      check_signal_lost(status);

      // Wait for return, port idle
      llr_beats = h.u_llr.beats;
      poll_signal_lost(1'b0, status);
      check_signal_back(status, llr_beats);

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
