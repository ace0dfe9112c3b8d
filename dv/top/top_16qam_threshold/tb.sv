// DP-16QAM chain near the threshold SNR, a beat every cycle

module tb #(
    parameter int SymbolsPerBeat = 16
);


  // Estimate landed well before this
  localparam int RingSettleCycles = 128;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    logic [31:0] rings, noise;

    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Read the rings once per superframe
      while (!h.u_adc.file_ended) begin
        h.wait_superframes(1);
        repeat (RingSettleCycles) @(posedge h.clk);
        if (h.u_adc.file_ended) break;
        h.read_rings(rings, noise);
        h.note("ring_superframe", h.u_llr.superframes);
        h.note("mimo_rde", rings);
        h.note("llr_noise", noise);
        $display("[%0d] superframe %0d: MIMO_RDE %h, LLR_NOISE %h", h.cycle, h.u_llr.superframes,
                 rings, noise);
      end
    end
    h.end_chain();
    h.finish();
  end

endmodule
