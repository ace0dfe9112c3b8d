// Capture steps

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

  // Capture beats of a tap, wait for it and save the image
  task automatic run_capture(input int number, input int tap, input int beats,
                             input longint unsigned address);
    logic [31:0] status, irq;
    int words = beats * tap_words(tap);
    int written = h.u_mem.beats_written;
    int waited = 0;

    h.write(h.RegMonCapture, {17'b0, 7'(beats), 5'b0, 3'(tap)});
    h.write(h.RegMonCaptureAddress, 32'(address));
    $display("[%0d] capture %0d of tap %0d, %0d words at %h", h.cycle, number, tap, words,
             address);
    h.write(h.RegIrqStatus, 32'h1FF);
    h.write(h.RegMonCommand, 32'h1);
    h.note($sformatf("capture_start_beat_%0d", number), h.u_adc.beats_played);

    // Wait for the capture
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
  endtask
