// Capture under AXI4 backpressure

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();
  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat), .FilePrefix("plain_")) plain ();

  localparam int DefaultCaptureBeats = 64;
  localparam int Captures = 5;

  `include "../common/capture.svh"

  task automatic run_captures();
    int capture_beats = int'(h.setting("capture_beats", DefaultCaptureBeats));

    // Start each capture 64 bytes short of a 4 KB boundary
    for (int number = 0; number < Captures; number++)
      run_capture(number, number % 5, capture_beats,
                  64'h1000_0000 + 64'(number) * 64'h0001_0000 + 64'h0FC0);
    h.note("captures", Captures);
    h.check(h.u_mem.protocol_errors == 0,
            $sformatf("%0d AXI4 protocol errors in the memory model", h.u_mem.protocol_errors));
  endtask

  initial begin
    // Match register timing, stall memory
    h.u_axil.max_delay = 0;
    plain.u_axil.max_delay = 0;
    h.u_mem.aw_stall_percent = 60;
    h.u_mem.w_stall_percent = 60;
    h.u_mem.b_max_delay = 24;

    fork
      begin
        bit locked;
        // Capture whether or not lock came, since capture needs only the taps to flow
        h.start_chain(chd_tb_pkg::PaceEvery, locked);
        run_captures();
        h.end_chain();
      end
      begin
        bit locked;
        plain.start_chain(chd_tb_pkg::PaceEvery, locked);
        plain.end_chain();
      end
    join
    h.check(plain.failures == 0, $sformatf("%0d failures in the chain without capture",
                                            plain.failures));
    h.finish();
  end

endmodule
