// DP-16QAM chain under SOP rotation, a beat every cycle

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam logic [15:0] RegMimoSingularityCount = 16'h0414;

  initial begin
    bit locked;
    logic [31:0] value;

    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Clear the acquisition events
      h.write(h.RegIrqStatus, 32'hFFFF_FFFF);
      h.read(RegMimoSingularityCount, value);
      h.note("singularities_at_lock", value);
    end
    h.end_chain();

    // Record lock losses and re-seeds
    h.read(h.RegIrqStatus, value);
    h.note("irq_status", value);
    h.read(RegMimoSingularityCount, value);
    h.note("singularities_at_end", value);
    h.finish();
  end

endmodule
