// Monitor SNR figures on the DP-16QAM chain, a beat every cycle

module tb #(
    parameter int SymbolsPerBeat = 16
);

  localparam int PollCycles = 1024;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] value;
    int readings = 0;

    h.start_chain(chd_tb_pkg::PaceEvery, locked);

    // Read both figures
    while (locked && !h.u_adc.file_ended) begin
      repeat (PollCycles) @(posedge h.clk);
      h.read(h.RegMonSnr, value);
      h.note("mon_snr", value[15:0]);
      h.read(h.RegMonInputSnr, value);
      h.note("mon_input_snr", value[15:0]);
      h.note("mon_beat", h.u_adc.beats_played);
      readings++;
      if (readings % 8 == 0) begin
        $display("[%0d] monitor: %0d readings, MON_INPUT_SNR %0.2f dB after %0d ADC beats",
                 h.cycle, readings, value[15:0] / 256.0, h.u_adc.beats_played);
      end
    end
    h.check(readings > 0, "no monitor reading after lock");
    h.end_chain();
    h.finish();
  end

endmodule
