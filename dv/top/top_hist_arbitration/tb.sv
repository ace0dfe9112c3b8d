// Histogram access arbitration

module tb
  import chd_tb_pkg::transfer_t;
#(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam logic [15:0] RegMonHistControl = 16'h0908;
  localparam logic [15:0] HistX = 16'h1000;
  localparam logic [31:0] HistEnable = 32'h11;
  localparam logic [31:0] HistFreeze = 32'h13;
  localparam int HoldCycles = 200;
  localparam int StreamReads = 36;
  localparam int ClearAfterReads = 4;

  // An access that finds the histogram port free is performed 5 or 6 cycles after its
  // address handshake. A clear may wait for the access in progress and for one read that
  // passes it over, so it is performed within three such accesses.
  localparam int FreeLatency = 6;
  localparam int QueuedLatency = 3 * FreeLatency;

  // An access held back by its own response slot is performed 4 or 5 cycles after the edge
  // at which the held response is taken
  localparam int ReleaseEarliest = 4;
  localparam int ReleaseLatest = 5;

  localparam int ReadSweep[8] = '{0, 1, 2, 3, 4, 5, 6, 8};
  localparam int StreamClears = 36;
  localparam int MixedAccesses = 24;

  logic [15:0] picked[4];
  logic [31:0] counts[4];
  logic [31:0] centre[64];
  logic [15:0] kept;

  // Edges from handshake to the edge that performs the access
  function automatic longint latency(input transfer_t transfer);
    return transfer.valid - 1 - transfer.handshake;
  endfunction

  function automatic logic [15:0] bin_address(input int in_phase, input int quadrature);
    return HistX + 16'(4 * (32 * in_phase + quadrature));
  endfunction

  // Pick the four fullest bins near the centre
  task automatic pick_bins();
    logic [31:0] count;
    for (int slot = 0; slot < 4; slot++) counts[slot] = 0;
    for (int in_phase = 12; in_phase < 20; in_phase++) begin
      for (int quadrature = 12; quadrature < 20; quadrature++) begin
        logic [15:0] address = bin_address(in_phase, quadrature);
        h.read(address, count);
        centre[8*(in_phase-12)+quadrature-12] = count;
        for (int slot = 0; slot < 4; slot++) begin
          if (count > counts[slot]) begin
            for (int later = 3; later > slot; later--) begin
              counts[later] = counts[later-1];
              picked[later] = picked[later-1];
            end
            counts[slot] = count;
            picked[slot] = address;
            break;
          end
        end
      end
    end
    for (int slot = 0; slot < 4; slot++)
      $display("[%0d] bin %h counts %0d", h.cycle, picked[slot], counts[slot]);
    h.check(counts[3] > 0, $sformatf("only %0d of the centre bins counted symbols",
                                     (counts[0] > 0) + (counts[1] > 0) + (counts[2] > 0)));
  endtask

  // Address of the centre bin that is the given one among those not picked
  function automatic logic [15:0] spare_bin(input int number);
    int seen = 0;
    for (int slot = 0; slot < 64; slot++) begin
      logic [15:0] address = bin_address(12 + slot / 8, 12 + slot % 8);
      if (address inside {picked[0], picked[1], picked[2], picked[3]}) continue;
      if (seen++ == number % 60) return address;
    end
    return HistX;
  endfunction

  // Clear a spare bin, never the kept one
  function automatic logic [15:0] clear_bin(input int number);
    return spare_bin(number) == kept ? spare_bin(59) : spare_bin(number);
  endfunction

  function automatic int centre_slot(input logic [15:0] address);
    int bin = int'(address - HistX) / 4;
    return 8 * (bin / 32 - 12) + bin % 32 - 12;
  endfunction

  // Pick the fullest bin among those not picked, which no case clears
  function automatic logic [15:0] kept_bin();
    logic [15:0] best = spare_bin(0);
    for (int number = 1; number < 60; number++)
      if (centre[centre_slot(spare_bin(number))] > centre[centre_slot(best)])
        best = spare_bin(number);
    return best;
  endfunction

  // Check one response against its expected data
  task automatic check_read(input transfer_t read, input logic [31:0] expected, input string what);
    h.check(read.resp == 2'b00 && read.data == expected, $sformatf(
            "%s: read of %h performed at edge %0d returned %h response %0d, expected %h",
            what, read.address, read.valid - 1, read.data, read.resp, expected));
  endtask

  // Measure accesses that find the port free
  task automatic free_port();
    transfer_t read, write;
    h.u_axil.begin_split();
    h.u_axil.issue_read(h.RegStatus);
    h.u_axil.wait_responses(1, 0);
    h.u_axil.issue_read(picked[3]);
    h.u_axil.wait_responses(2, 0);
    repeat (8) @(posedge h.clk);
    h.u_axil.issue_write(picked[3], 32'h0);
    h.u_axil.wait_responses(2, 1);
    read = h.u_axil.reads[1];
    write = h.u_axil.writes[0];
    $display("[%0d] free port: register read %0d, histogram read %0d, clear %0d edges", h.cycle,
             latency(h.u_axil.reads[0]), latency(read), latency(write));
    h.note("free_read_latency", latency(read));
    h.note("free_clear_latency", latency(write));
    check_read(read, counts[3], "free port");
    h.check(latency(read) inside {[5 : FreeLatency]} && latency(write) inside {[5 : FreeLatency]},
            $sformatf("histogram read and clear on a free port performed after %0d and %0d edges, expected 5 or 6",
                      latency(read), latency(write)));
    h.u_axil.end_split();
  endtask

  // Clear a bin while a stream of reads of it is queued
  task automatic clear_behind_stream();
    transfer_t write;
    int ahead = 0;
    int counted = 0;
    h.u_axil.begin_split();
    fork
      for (int index = 0; index < StreamReads; index++) h.u_axil.issue_read(picked[0]);
      begin
        while (h.u_axil.reads.size() < ClearAfterReads) @(posedge h.clk);
        h.u_axil.issue_write(picked[0], 32'h0);
      end
    join
    h.u_axil.wait_responses(StreamReads, 1);
    write = h.u_axil.writes[0];

    for (int index = 0; index < StreamReads; index++) begin
      transfer_t read = h.u_axil.reads[index];
      if (read.valid < write.valid) counted++;
      if (read.valid > write.handshake + 1 && read.valid < write.valid) ahead++;
      check_read(read, read.valid < write.valid ? counts[0] : 32'h0,
                 $sformatf("stream read %0d", index));
    end
    $display("[%0d] stream: clear handshake at %0d, performed after %0d edges, %0d reads performed between, %0d of %0d reads before it",
             h.cycle, write.handshake, latency(write), ahead, counted, StreamReads);
    h.note("stream_clear_latency", latency(write));
    h.note("stream_reads_ahead", ahead);
    h.check(write.resp == 2'b00, $sformatf("stream clear answered %0d", write.resp));
    h.check(latency(write) <= QueuedLatency, $sformatf(
            "clear queued beside a read stream performed %0d edges after its handshakes, bound %0d",
            latency(write), QueuedLatency));
    h.check(ahead <= 2, $sformatf(
            "%0d reads performed between the clear's handshakes and the clear, at most 2 may go ahead",
            ahead));
    h.u_axil.end_split();
  endtask

  // Clear a bin while a read response is held
  task automatic clear_beside_held_read();
    transfer_t write;
    longint released;
    longint start = longint'(h.cycle);
    h.u_axil.begin_split();
    h.u_axil.hold_rready = 1;
    h.u_axil.issue_read(picked[1]);
    while (h.u_axil.reads[0].valid < 0) @(posedge h.clk);
    h.u_axil.issue_read(picked[1]);
    repeat (4) @(posedge h.clk);
    h.u_axil.issue_write(picked[1], 32'h0);
    while (longint'(h.cycle) < start + HoldCycles) @(posedge h.clk);
    h.u_axil.hold_rready = 0;
    h.u_axil.wait_responses(2, 1);
    write = h.u_axil.writes[0];

    $display("[%0d] held read: clear handshake at %0d, performed after %0d edges, read data taken at %0d",
             h.cycle, write.handshake, latency(write), h.u_axil.reads[0].taken);
    h.note("held_read_clear_latency", latency(write));
    released = h.u_axil.reads[1].valid - 1 - h.u_axil.reads[0].taken;
    $display("[%0d] held read: read behind it performed %0d edges after the held one was taken",
             h.cycle, released);
    check_read(h.u_axil.reads[0], counts[1], "held read");
    check_read(h.u_axil.reads[1], 32'h0, "read behind the held read, performed after the clear");
    h.check(released inside {[ReleaseEarliest : ReleaseLatest]}, $sformatf(
            "read behind the held read performed %0d edges after the held R beat was taken, expected 4 or 5",
            released));
    h.check(write.resp == 2'b00, $sformatf("clear beside a held read answered %0d", write.resp));
    h.check(latency(write) <= FreeLatency, $sformatf(
            "clear beside a held read performed %0d edges after its handshakes, bound %0d",
            latency(write), FreeLatency));
    h.u_axil.end_split();
  endtask

  // Read a bin while a clear response is held
  task automatic read_beside_held_clear();
    transfer_t read;
    longint released;
    longint start = longint'(h.cycle);
    h.u_axil.begin_split();
    h.u_axil.hold_bready = 1;
    h.u_axil.issue_write(picked[3], 32'h0);
    while (h.u_axil.writes[0].valid < 0) @(posedge h.clk);
    h.u_axil.issue_write(picked[2], 32'h0);
    repeat (4) @(posedge h.clk);
    h.u_axil.issue_read(picked[2]);
    while (longint'(h.cycle) < start + HoldCycles) @(posedge h.clk);
    h.u_axil.hold_bready = 0;
    h.u_axil.wait_responses(1, 2);
    read = h.u_axil.reads[0];

    $display("[%0d] held clear: read handshake at %0d, performed after %0d edges, clear response taken at %0d",
             h.cycle, read.handshake, latency(read), h.u_axil.writes[0].taken);
    h.note("held_clear_read_latency", latency(read));
    released = h.u_axil.writes[1].valid - 1 - h.u_axil.writes[0].taken;
    $display("[%0d] held clear: clear behind it performed %0d edges after the held one was taken",
             h.cycle, released);
    check_read(read, counts[2], "read beside a held clear, performed before the second clear");
    h.check(released inside {[ReleaseEarliest : ReleaseLatest]}, $sformatf(
            "clear behind the held clear performed %0d edges after the held B response was taken, expected 4 or 5",
            released));
    h.check(latency(read) <= FreeLatency, $sformatf(
            "read beside a held clear performed %0d edges after its handshake, bound %0d",
            latency(read), FreeLatency));
    h.check(h.u_axil.writes[0].resp == 2'b00 && h.u_axil.writes[1].resp == 2'b00,
            "clear beside a held clear not answered OKAY");
    h.u_axil.end_split();
  endtask

  // Read a bin at an offset after the handshakes of a clear whose response is held
  task automatic read_after_held_clear(input int offset);
    transfer_t read, write;
    longint start = longint'(h.cycle);
    logic [15:0] cleared = clear_bin(1 + offset);
    bit read_first;
    h.u_axil.begin_split();
    h.u_axil.hold_bready = 1;
    fork
      h.u_axil.issue_write(cleared, 32'h0);
      begin
        repeat (offset) @(posedge h.clk);
        h.u_axil.issue_read(kept);
      end
    join
    while (longint'(h.cycle) < start + HoldCycles) @(posedge h.clk);
    h.u_axil.hold_bready = 0;
    h.u_axil.wait_responses(1, 1);
    read = h.u_axil.reads[0];
    write = h.u_axil.writes[0];
    centre[centre_slot(cleared)] = 0;

    // Expect the read first only when both handshakes fall in one cycle
    read_first = read.handshake == write.handshake;
    $display("[%0d] held clear, read %0d cycles after it: clear performed at edge %0d, read performed at edge %0d after %0d edges, clear response taken at %0d",
             h.cycle, read.handshake - write.handshake, write.valid - 1, read.valid - 1,
             latency(read), write.taken);
    h.note($sformatf("held_clear_read_%0d_latency", offset), latency(read));
    check_read(read, centre[centre_slot(kept)], $sformatf("read %0d cycles after a held clear", offset));
    h.check(read.valid < write.taken, $sformatf(
            "read %0d cycles after a held clear answered at %0d, after the clear's response was taken at %0d",
            offset, read.valid, write.taken));
    h.check(latency(read) <= 2 * FreeLatency, $sformatf(
            "read %0d cycles after a held clear performed %0d edges after its handshake, bound %0d",
            offset, latency(read), 2 * FreeLatency));
    h.check(read_first ? read.valid < write.valid : write.valid < read.valid, $sformatf(
            "read with its handshake %0d cycles after the clear's performed %s it",
            read.handshake - write.handshake, read.valid < write.valid ? "before" : "after"));
    h.check(write.resp == 2'b00, $sformatf("held clear answered %0d", write.resp));
    h.u_axil.end_split();
  endtask

  // Read a bin while a stream of clears is queued
  task automatic read_behind_clear_stream();
    transfer_t read;
    int ahead = 0;
    int late = 0;
    h.u_axil.begin_split();
    fork
      for (int index = 0; index < StreamClears; index++)
        h.u_axil.issue_write(clear_bin(10 + index), 32'h0);
      begin
        while (h.u_axil.writes.size() < ClearAfterReads) @(posedge h.clk);
        h.u_axil.issue_read(kept);
      end
    join
    h.u_axil.wait_responses(1, StreamClears);
    read = h.u_axil.reads[0];

    for (int index = 0; index < StreamClears; index++) begin
      transfer_t write = h.u_axil.writes[index];
      if (write.valid > read.handshake + 1 && write.valid < read.valid) ahead++;
      if (latency(write) > QueuedLatency || write.resp != 2'b00) late++;
      centre[centre_slot(write.address)] = 0;
    end
    $display("[%0d] clear stream: read handshake at %0d, performed after %0d edges, %0d clears performed between",
             h.cycle, read.handshake, latency(read), ahead);
    h.note("stream_read_latency", latency(read));
    h.note("stream_clears_ahead", ahead);
    check_read(read, centre[centre_slot(kept)], "read queued beside a clear stream");
    h.check(latency(read) <= QueuedLatency, $sformatf(
            "read queued beside a clear stream performed %0d edges after its handshake, bound %0d",
            latency(read), QueuedLatency));
    h.check(ahead <= 2, $sformatf(
            "%0d clears performed between the read's handshake and the read, at most 2 may go ahead",
            ahead));
    h.check(late == 0, $sformatf("%0d clears of the stream late or not answered OKAY", late));
    h.u_axil.end_split();
  endtask

  // Run a read stream and a clear stream together
  task automatic mixed_streams();
    int late_reads = 0;
    int late_clears = 0;
    int worst = 0;
    h.u_axil.begin_split();
    fork
      for (int index = 0; index < MixedAccesses; index++) h.u_axil.issue_read(kept);
      for (int index = 0; index < MixedAccesses; index++)
        h.u_axil.issue_write(clear_bin(10 + index), 32'h0);
    join
    h.u_axil.wait_responses(MixedAccesses, MixedAccesses);

    for (int index = 0; index < MixedAccesses; index++) begin
      transfer_t read = h.u_axil.reads[index];
      transfer_t write = h.u_axil.writes[index];
      if (latency(read) > worst) worst = int'(latency(read));
      if (latency(write) > worst) worst = int'(latency(write));
      if (latency(read) > QueuedLatency) late_reads++;
      if (latency(write) > QueuedLatency || write.resp != 2'b00) late_clears++;
      check_read(read, centre[centre_slot(kept)], $sformatf("mixed stream read %0d", index));
    end
    $display("[%0d] mixed streams: %0d reads and %0d clears, worst latency %0d edges", h.cycle,
             MixedAccesses, MixedAccesses, worst);
    h.note("mixed_worst_latency", worst);
    h.check(late_reads == 0 && late_clears == 0, $sformatf(
            "%0d reads and %0d clears of the mixed streams performed later than %0d edges after their handshakes",
            late_reads, late_clears, QueuedLatency));
    h.u_axil.end_split();
  endtask

  initial begin
    logic [31:0] control;
    int count_beats;

    // Count symbols into cleared bins, then freeze
    h.begin_chain(chd_tb_pkg::PaceEvery);
    h.u_axil.max_delay = 0;
    for (int in_phase = 12; in_phase < 20; in_phase++)
      for (int quadrature = 12; quadrature < 20; quadrature++)
        h.write(bin_address(in_phase, quadrature), 32'h0);
    h.write(RegMonHistControl, HistEnable);
    count_beats = int'(h.setting("count_beats", 1500));
    while (h.u_adc.beats_played < count_beats && !h.u_adc.file_ended) @(posedge h.clk);
    h.write(RegMonHistControl, HistFreeze);
    h.read(RegMonHistControl, control);
    h.check(control == HistFreeze, $sformatf("MON_HIST_CONTROL reads %h", control));
    $display("[%0d] histogram frozen after %0d ADC beats", h.cycle, h.u_adc.beats_played);
    pick_bins();
    kept = kept_bin();
    $display("[%0d] bin %h kept for reads beside clears, counts %0d", h.cycle, kept,
             centre[centre_slot(kept)]);

    if (h.failures == 0) begin
      $display("[%0d] case 0, accesses on a free port", h.cycle);
      free_port();
      $display("[%0d] case 1, clear queued beside %0d reads", h.cycle, StreamReads);
      clear_behind_stream();
      $display("[%0d] case 2, clear beside a read held %0d cycles", h.cycle, HoldCycles);
      clear_beside_held_read();
      $display("[%0d] case 3, read beside a clear held %0d cycles", h.cycle, HoldCycles);
      read_beside_held_clear();
      for (int index = 0; index < $size(ReadSweep); index++) begin
        $display("[%0d] case 4, read %0d cycles after a clear held %0d cycles", h.cycle,
                 ReadSweep[index], HoldCycles);
        read_after_held_clear(ReadSweep[index]);
      end
      $display("[%0d] case 5, read queued beside %0d clears", h.cycle, StreamClears);
      read_behind_clear_stream();
      $display("[%0d] case 6, %0d reads and %0d clears queued together", h.cycle, MixedAccesses,
               MixedAccesses);
      mixed_streams();

      // Check every bin cleared
      for (int slot = 0; slot < 4; slot++)
        h.expect_read(picked[slot], 32'hFFFFFFFF, 32'h0, "cleared bin");

      // Check the other centre bins cleared or kept
      for (int number = 0; number < 60; number++)
        h.expect_read(spare_bin(number), 32'hFFFFFFFF, centre[centre_slot(spare_bin(number))],
                      "centre bin after the clear streams");
    end
    h.finish();
  end

endmodule
