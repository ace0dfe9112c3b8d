// Capture under AXI4 backpressure

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();
  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat), .FilePrefix("plain_")) plain ();

  localparam int DefaultCaptureBeats = 64;
  localparam int Captures = 5;

  // Count words per tap beat
  function automatic int tap_words(input int tap);
    case (tap)
      0: return SymbolsPerBeat / 2;
      1, 2: return 5 * SymbolsPerBeat / 8;
      default: return 3 * SymbolsPerBeat / 8;
    endcase
  endfunction

  // Save a capture's memory image
  task automatic save_capture(input int number, input longint unsigned address, input int words);
    int file = $fopen(h.own_path($sformatf("capture_%0d.txt", number)), "w");
    int missing = 0;
    for (int word = 0; word < words; word++) begin
      for (int index = 15; index >= 0; index--) begin
        longint unsigned byte_address = address + 16 * word + index;
        if (!h.u_mem.byte_written(byte_address)) missing++;
        $fwrite(file, "%02h", h.u_mem.read_byte(byte_address));
      end
      $fwrite(file, "\n");
    end
    $fclose(file);
    h.check(missing == 0, $sformatf("capture %0d: %0d bytes never written", number, missing));
  endtask

  task automatic run_captures();
    logic [31:0] status, irq;
    longint unsigned address;
    int words, written, waited;
    int capture_beats = int'(h.setting("capture_beats", DefaultCaptureBeats));

    for (int number = 0; number < Captures; number++) begin
      int tap = number % 5;

      // Start each capture 64 bytes short of a 4 KB boundary
      address = 64'h1000_0000 + 64'(number) * 64'h0001_0000 + 64'h0FC0;
      words = capture_beats * tap_words(tap);
      written = h.u_mem.beats_written;
      h.write(h.RegMonCapture, {17'b0, 7'(capture_beats), 5'b0, 3'(tap)});
      h.write(h.RegMonCaptureAddress, 32'(address));
      $display("[%0d] capture %0d of tap %0d, %0d words at %h", h.cycle, number, tap, words,
               address);
      h.write(h.RegIrqStatus, 32'h1FF);
      h.write(h.RegMonCommand, 32'h1);

      // Wait for the capture
      waited = 0;
      do begin
        repeat (32) @(posedge h.clk);
        waited += 32;
        h.read(h.RegMonStatus, status);
      end while (status[0] && waited < 8000 + 8 * words);
      h.check(status[2:0] == 3'b010, $sformatf("capture %0d ends with MON_STATUS %h", number,
                                                status));
      h.read(h.RegIrqStatus, irq);
      h.check(irq[6] && !irq[7], $sformatf("capture %0d ends with IRQ_STATUS %h", number, irq));
      h.check(h.u_mem.beats_written - written == words,
              $sformatf("capture %0d wrote %0d words, expected %0d", number,
                        h.u_mem.beats_written - written, words));
      save_capture(number, address, words);
      h.note($sformatf("capture_tap_%0d", number), tap);
    end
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
