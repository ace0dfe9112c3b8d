// ADC saturation burst in traffic

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    h.end_chain();
    h.note_register("status", h.RegStatus);
    h.note_register("clip_count_xi", h.RegFeClipCountXi);
    h.note_register("clip_count_xq", h.RegFeClipCountXi + 16'h4);
    h.note_register("clip_count_yi", h.RegFeClipCountXi + 16'h8);
    h.note_register("clip_count_yq", h.RegFeClipCountXi + 16'hC);
    h.finish();
  end

endmodule
