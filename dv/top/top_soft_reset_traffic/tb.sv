// Soft reset in traffic with 16QAM and fixed dispersion, then lock again

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;

  initial begin
    bit locked;
    logic [31:0] mode, cd;
    int relock_beats;

    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Soft reset mid superframe
      h.wait_superframes(2);
      h.u_llr.wait_beats(BeatsPerSuperframe / 2 + 7);
      $display("[%0d] soft reset in traffic", h.cycle);
      h.note("soft_reset_cycle", h.cycle);
      h.soft_reset(20);

      // Check the kept configuration
      h.read(h.RegMode, mode);
      h.read(h.RegCdFixed, cd);
      h.check(mode[1:0] == 2'(h.setting("mode", 0)),
              $sformatf("MODE reads %h after the soft reset", mode));
      h.check(16'(cd) == 16'(h.setting("cd_ps_nm", 0)),
              $sformatf("CD_FIXED reads %h after the soft reset", cd));
      h.u_llr.expect_mode(mode_t'(mode[0]));

      // Wait for lock again
      relock_beats = int'(h.setting("relock_beats", 5000));
      h.wait_lock(h.u_adc.beats_played + relock_beats, locked);
      h.check(locked, $sformatf("no frame lock within %0d ADC beats of the soft reset",
                                relock_beats));
      if (locked) $display("[%0d] frame lock again", h.cycle);
    end
    h.end_chain();
    h.finish();
  end

endmodule
