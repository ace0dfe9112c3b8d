// Loss of signal in the middle of a 16QAM superframe and its return, with the RDE rings

module tb #(
    parameter int SymbolsPerBeat = 16
);


  // One superframe to the next start and the ring loop budget of two
  localparam int RingBeats = 3 * 8192 / SymbolsPerBeat;

  // Dark beats through the front end and a poll, half of LOS_BEATS
  localparam int FadeBeats = 64;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  `include "../common/signal_loss.svh"

  initial begin
    bit locked;
    logic [31:0] status, rings, noise;
    int llr_beats;
    int relock_beats;
    int loss_beat;
    int lock_beat;
    int offset_before;
    int cleared_beat;

    relock_beats = int'(h.setting("relock_beats", 5000));
    loss_beat = int'(h.setting("loss_beat", 0));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Wait for RDE on a valid estimate
      h.wait_rde(RingBeats, "frame lock", rings, noise);
      h.check(h.u_adc.beats_played < loss_beat, $sformatf(
              "RDE started after %0d ADC beats, not before the loss at %0d",
              h.u_adc.beats_played,
              loss_beat
              ));
      h.note("rde_beat", h.u_adc.beats_played);
      $display("[%0d] RDE on after %0d ADC beats, MIMO_RDE %h", h.cycle, h.u_adc.beats_played,
               rings);

      // Wait for the estimate to clear, then the loss
      cleared_beat = -1;
      do begin
        repeat (16) @(posedge h.clk);
        h.read_rings(rings, noise);
        h.read(h.RegStatus, status);
        if (h.rde_running(rings, noise)) offset_before = int'(rings[24:8]);
        if (cleared_beat < 0 && !rings[2] && !noise[17] && !status[3]) begin
          cleared_beat = h.u_adc.beats_played;
          $display("[%0d] estimate cleared after %0d ADC beats, STATUS %h", h.cycle, cleared_beat,
                   status);
        end
      end while (!status[3] && !h.u_adc.file_ended);
      h.check(status[3], "STATUS.signal_lost never set");
      h.check(cleared_beat >= 0, "estimate not seen cleared before STATUS.signal_lost");
      h.check(
          cleared_beat >= loss_beat && cleared_beat <= loss_beat + FadeBeats, $sformatf(
          "estimate cleared after %0d ADC beats, the loss starts at %0d", cleared_beat, loss_beat));
      h.check(!rings[2] && !noise[17], $sformatf(
              "estimate valid with the signal lost: MIMO_RDE %h, LLR_NOISE %h", rings, noise));
      h.note("cleared_beat", cleared_beat);
      h.note("offset_before", offset_before);
      check_signal_lost(status);

      // Wait for return, port idle, rings on CMA
      llr_beats = h.u_llr.beats;
      do begin
        repeat (16) @(posedge h.clk);
        h.read(h.RegStatus, status);
        h.read(h.RegMimoRde, rings);
        h.check(!rings[2], $sformatf("estimate valid with the signal lost: MIMO_RDE %h", rings));
      end while (status[3] && !h.u_adc.file_ended);
      check_signal_back(status, llr_beats);

      // Lock again, the estimate clear until then
      h.wait_lock(h.u_adc.beats_played + relock_beats, locked);
      h.check(locked, $sformatf("no frame lock within %0d ADC beats of the return", relock_beats));
      if (locked) begin
        $display("[%0d] frame lock again", h.cycle);
        lock_beat = h.u_adc.beats_played;
        h.note("relock_beat", lock_beat);
        h.read(h.RegMimoRde, rings);
        h.check(!rings[2], $sformatf("estimate valid at frame lock: MIMO_RDE %h", rings));

        // RDE again on a fresh estimate
        h.wait_rde(RingBeats, "frame lock again", rings, noise);
        h.note("offset_after", int'(rings[24:8]));
        $display("[%0d] RDE on again %0d ADC beats after lock, ring offset %0d before, %0d after",
                 h.cycle, h.u_adc.beats_played - lock_beat, offset_before, rings[24:8]);
      end
    end
    h.end_chain();
    h.finish();
  end

endmodule
