// Shadow commit of differential decoding while locked

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;

  initial begin
    bit locked;
    logic [31:0] status;

    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Commit mid-superframe
      h.wait_superframes(2);
      h.u_llr.wait_beats(BeatsPerSuperframe / 3);
      $display("[%0d] commit of differential decoding", h.cycle);
      h.note("commit_cycle", h.cycle);
      h.write(h.RegMode, 32'h2);
      h.write(h.RegCommand, 32'h1);

      // Wait for the commit
      do begin
        repeat (64) @(posedge h.clk);
        h.read(h.RegStatus, status);
      end while (status[0] && !h.u_adc.file_ended);
      h.check(!status[0], "commit_busy still set");
      h.check(status[2], $sformatf("lock lost across the commit, STATUS %h", status));
      $display("[%0d] commit finished", h.cycle);
      h.expect_read(h.RegMode, 32'h3, 32'h2, "MODE after the commit");
    end
    h.end_chain();
    h.finish();
  end

endmodule
