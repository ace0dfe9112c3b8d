// Mode commit in lock

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;

  initial begin
    bit locked;
    logic [31:0] status;
    int switch_beat;

    switch_beat = int'(h.setting("switch_beat", 0));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Commit before the switch
      h.check(h.u_adc.beats_played < switch_beat - BeatsPerSuperframe / 2,
              $sformatf("lock after ADC beat %0d, too late for the switch at %0d",
                        h.u_adc.beats_played, switch_beat));
      while (h.u_adc.beats_played < switch_beat - BeatsPerSuperframe / 2) @(posedge h.clk);
      $display("[%0d] commit of 16QAM at ADC beat %0d", h.cycle, h.u_adc.beats_played);
      h.u_llr.check_mode = 0;
      h.write(h.RegMode, 32'h1);
      h.write(h.RegCommand, 32'h1);

      // Wait for the commit
      do begin
        repeat (64) @(posedge h.clk);
        h.read(h.RegStatus, status);
      end while (status[0] && !h.u_adc.file_ended);
      h.check(!status[0], "commit_busy still set");
      h.check(status[2], $sformatf("lock lost across the mode change, STATUS %h", status));
      $display("[%0d] commit finished", h.cycle);
    end
    h.end_chain();
    h.finish();
  end

endmodule
