// Late and early tagged commits of the mode in lock

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;
  localparam int LateCycles = 477;
  localparam int EarlyCycles = 50;

  // Commit a mode a given number of cycles after a tag change
  task automatic commit_after(input longint change_cycle, input int delay, input logic [31:0] tag,
                              input logic [31:0] mode, input string name);
    logic [31:0] value;
    longint start_cycle;

    // Write the shadow set and confirm the tag before the commit
    h.write(h.RegMode, mode);
    while (h.cycle + 24 < change_cycle + delay) @(posedge h.clk);
    h.expect_read(h.RegFsyncSfTag, 32'hFFFFFFFF, tag, {"FSYNC_SF_TAG before the ", name});
    h.expect_read(h.RegFsyncStatus, 32'h200, 32'h200, {"sf_tag_valid before the ", name});
    h.expect_read(h.RegStatus, 32'h7, 32'h4, {"STATUS before the ", name});
    while (h.cycle < change_cycle + delay) @(posedge h.clk);

    // Commit and confirm that the tag has not moved
    start_cycle = h.cycle;
    h.write(h.RegCommand, 32'h1);
    $display("[%0d] %s of mode %0d, write from cycle %0d, %0d to %0d cycles after the tag change",
             h.cycle, name, mode, start_cycle, start_cycle - change_cycle, h.cycle - change_cycle);
    h.note({name, "_cycle"}, start_cycle);
    h.note({name, "_after_tag"}, start_cycle - change_cycle);
    h.note({name, "_tag"}, tag);
    h.expect_read(h.RegFsyncSfTag, 32'hFFFFFFFF, tag, {"FSYNC_SF_TAG after the ", name});

    // Wait for the commit to finish
    do begin
      repeat (64) @(posedge h.clk);
      h.read(h.RegStatus, value);
    end while (value[0] && !h.u_adc.file_ended);
    h.check(!value[0], {"commit_busy still set after the ", name});
    h.check(value[2], $sformatf("lock lost across the %s, STATUS %h", name, value));
    $display("[%0d] %s finished", h.cycle, name);
  endtask

  initial begin
    bit locked;
    bit found;
    longint change_cycle;
    logic [31:0] tag;
    int qam_beat;
    int qpsk_beat;

    qam_beat = int'(h.setting("qam_beat", 0));
    qpsk_beat = int'(h.setting("qpsk_beat", 0));

    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      h.u_llr.check_mode = 0;
      h.write(h.RegCommitHold, 32'd2);

      // Commit 16QAM late under the tag of the superframe before the switch
      h.wait_sf_tag(qam_beat - BeatsPerSuperframe, change_cycle, tag, found);
      commit_after(change_cycle, LateCycles, tag, 32'h1, "late_commit");

      // Commit QPSK early under the tag of the superframe of the switch back
      h.wait_sf_tag(qpsk_beat, change_cycle, tag, found);
      commit_after(change_cycle, EarlyCycles, tag, 32'h0, "early_commit");
    end
    h.end_chain();
    h.finish();
  end

endmodule
