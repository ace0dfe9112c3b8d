// A fade of a few beats in 16QAM lock

module tb #(
    parameter int SymbolsPerBeat = 16
);

  // One superframe to the next start and the ring loop budget of two
  localparam int RingBeats = 3 * 8192 / SymbolsPerBeat;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  `include "../common/signal_loss.svh"

  initial begin
    bit locked;
    logic [31:0] rings, noise;
    int fade_beat;
    int fade_end;

    fade_beat = int'(h.setting("fade_beat", 0));
    fade_end = fade_beat + int'(h.setting("fade_beats", 0));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Wait for RDE on a valid estimate
      h.wait_rde(RingBeats, "frame lock", rings, noise);
      h.check(h.u_adc.beats_played < fade_beat, $sformatf(
              "RDE started after %0d ADC beats, not before the fade at %0d",
              h.u_adc.beats_played, fade_beat));
      $display("[%0d] RDE on after %0d ADC beats, MIMO_RDE %h", h.cycle, h.u_adc.beats_played,
               rings);

      // Follow the lock through the fade
      follow_lock(fade_end, int'(h.setting("relock_beats", 20000)));
    end
    h.end_chain();
    h.finish();
  end

endmodule
