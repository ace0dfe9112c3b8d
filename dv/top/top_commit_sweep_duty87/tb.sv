// Tagged mode commits swept across the superframe at 87 % duty

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;

  // Perform COMMAND.commit at a cycle and note where it stood against the tag
  task automatic commit_at(input int index, input longint change_cycle, input int delay,
                           input logic [31:0] tag);
    logic [31:0] status;
    logic [31:0] tag_after;
    logic [15:0] lead;
    longint performed;
    int beats;

    // Confirm an idle commit path when the delay leaves room for the reads
    if (delay >= 24) begin
      h.read(h.RegStatus, status);
      h.check(status[2:0] == 3'b100, $sformatf(
              "commit %0d: STATUS %h before the commit, expected locked with no commit in flight",
              index, status));
    end
    while (h.cycle < change_cycle + delay) @(posedge h.clk);

    // Commit and take the ADC beat count at the first cycle of the response
    h.u_axil.begin_split();
    h.u_axil.issue_write(h.RegCommand, 32'h1);
    while (h.u_axil.writes[0].valid < 0) @(posedge h.clk);
    beats = h.u_adc.beats_played;
    performed = h.u_axil.writes[0].valid - 1;
    h.u_axil.end_split();
    lead = tag[15:0] - 16'(beats);

    // Confirm that the tag did not move before the commit
    h.read(h.RegStatus, status);
    h.read(h.RegFsyncSfTag, tag_after);
    h.check(tag_after == tag, $sformatf(
            "commit %0d: FSYNC_SF_TAG moved from %h to %h around the commit", index, tag,
            tag_after));
    $display("[%0d] commit %0d performed at edge %0d, %0d cycles after the tag update, tag input beat %0d, %0d ADC beats taken, lead %0d, commit_waiting %0d",
             h.cycle, index, performed, performed - change_cycle, tag[15:0], beats,
             $signed(lead), status[1]);
    h.note($sformatf("commit_%0d_after_tag", index), performed - change_cycle);
    h.note($sformatf("commit_%0d_tag", index), tag[15:0]);
    h.note($sformatf("commit_%0d_lead", index), $signed(lead));
    h.note($sformatf("commit_%0d_waiting", index), status[1]);

    // Let a waiting request take its set before the next shadow write
    while (status[1] && h.cycle < performed + 3 * BeatsPerSuperframe) begin
      repeat (8) @(posedge h.clk);
      h.read(h.RegStatus, status);
    end
    h.check(!status[1], $sformatf("commit %0d: still waiting %0d cycles after the commit", index,
                                  3 * BeatsPerSuperframe));
  endtask

  initial begin
    bit locked;
    bit found;
    longint change_cycle;
    logic [31:0] tag;
    int commits;
    int window;
    int delay;
    int switch_beat;
    int target;

    commits = int'(h.setting("commits", 0));
    window = int'(h.setting("window_cycles", 0));
    h.check(commits > 0, "no commits in the settings");

    h.start_chain(chd_tb_pkg::PaceDuty, locked);
    if (locked) begin
      h.u_llr.check_mode = 0;
      h.u_axil.max_delay = 0;
      h.write(h.RegCommitHold, 32'(h.setting("commit_hold", 2)));

      for (int index = 0; index < commits && h.failures == 0; index++) begin
        delay = int'(h.setting($sformatf("delay_%0d", index), -1));
        switch_beat = int'(h.setting($sformatf("switch_beat_%0d", index), -1));

        // Take the switch's own tag inside the window, the one before it after the window
        target = delay < window ? switch_beat : switch_beat - BeatsPerSuperframe;

        h.write(h.RegMode, index % 2 == 0 ? 32'h1 : 32'h0);
        h.wait_sf_tag(target, change_cycle, tag, found);
        h.check(found, $sformatf("commit %0d: no tag update near input beat %0d", index, target));
        if (!found) break;
        commit_at(index, change_cycle, delay, tag);
      end
    end
    h.end_chain();
    h.finish();
  end

endmodule
