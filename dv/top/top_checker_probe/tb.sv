// Invariant checkers made to fire at 128 symbols per beat

module tb #(
    parameter int SymbolsPerBeat = 128
);

  localparam int ProbeGap = 64;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  event probe_cpr;
  event probe_llr;
  event probe_chain;

  initial begin
    bit locked;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (!locked) h.finish();

    // Force one fault per checker
    h.u_llr.wait_beats(2 * ProbeGap);
    $display("[%0d] probe: start, %0d LLR beats", h.cycle, h.u_llr.beats);
    $display("[%0d] probe: phase continuity", h.cycle);
    ->probe_cpr;
    repeat (ProbeGap) @(posedge h.clk);
    $display("[%0d] probe: LLR sign", h.cycle);
    ->probe_llr;
    repeat (ProbeGap) @(posedge h.clk);
    $display("[%0d] probe: symbol count", h.cycle);
    ->probe_chain;
    repeat (8) @(posedge h.clk);
    $display("[%0d] probe: end", h.cycle);
    $finish;
  end

endmodule
