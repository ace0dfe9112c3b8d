// Frame synchronizer status across the start of tracking

module tb
  import chd_tb_pkg::transfer_t;
#(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int StepFrame = 5;
  localparam int StatusEvery = 64;

  // Stream results, cycles are the edges that performed the reads
  bit stop = 0;
  int first_step = -1;
  int fsync_reads = 0;
  int unlocked_reads = 0;
  int wrong_reads = 0;
  longint track_cycle = -1;
  longint lock_cycle = -1;
  longint tag_cycle = -1;
  longint last_cycle = -1;
  longint first_wrong = -1;
  longint last_wrong = -1;
  logic [3:0] peak = '0;
  logic [3:0] first_wrong_value = '0;

  // Judge one streamed read
  task automatic judge(input transfer_t read);
    longint performed = read.valid - 1;
    last_cycle = performed;
    if (read.address == h.RegStatus) begin
      if (first_step < 0) first_step = int'(read.data[6:4]);
      if (read.data[6:4] == h.StepTrack && track_cycle < 0) track_cycle = performed;
      return;
    end
    fsync_reads++;
    if (lock_cycle < 0) begin
      if (read.data[0]) begin
        lock_cycle = performed;
        peak = read.data[7:4];
        $display("[%0d] frame lock read at edge %0d, quadrant_x %0d, quadrant_y %0d", h.cycle,
                 performed, peak[1:0], peak[3:2]);
      end
    end else begin
      if (!read.data[0]) unlocked_reads++;
      if (read.data[7:4] != peak) begin
        if (first_wrong < 0) begin
          first_wrong = performed;
          first_wrong_value = read.data[7:4];
        end
        last_wrong = performed;
        wrong_reads++;
      end
    end
    if (read.data[9] && tag_cycle < 0) begin
      tag_cycle = performed;
      $display("[%0d] sf_tag_valid read at edge %0d", h.cycle, performed);
    end
  endtask

  initial begin
    logic [31:0] status;
    logic [31:0] slips;
    automatic int step = 0;
    automatic int judged = 0;
    automatic int lock_beats = int'(h.setting("lock_beats", 5000));
    automatic longint after_tag = h.setting("after_tag_cycles", 1024);

    // Wait for the frame step, past centring (step 7)
    h.begin_chain(chd_tb_pkg::PaceEvery);
    h.u_axil.max_delay = 0;
    do begin
      repeat (16) @(posedge h.clk);
      h.read(h.RegStatus, status);
      if (int'(status[6:4]) != step)
        $display("[%0d] acquisition step %0d after %0d ADC beats", h.cycle, status[6:4],
                 h.u_adc.beats_played);
      step = int'(status[6:4]);
    end while (step != StepFrame && step != h.StepTrack && h.u_adc.beats_played < lock_beats && !h.u_adc.file_ended);
    h.check(step == StepFrame, $sformatf("step %0d instead of the frame step before the stream",
                                         step));

    // Stream FSYNC_STATUS reads, with a STATUS read among them
    if (step == StepFrame) begin
      $display("[%0d] reading FSYNC_STATUS back to back", h.cycle);
      h.u_axil.begin_split();
      fork
        for (int index = 0; !stop; index++)
          h.u_axil.issue_read(index % StatusEvery == 0 ? h.RegStatus : h.RegFsyncStatus);
        while (!stop) begin
          @(posedge h.clk);
          for (; judged < h.u_axil.reads_done; judged++) judge(h.u_axil.reads[judged]);
          if (tag_cycle >= 0 && last_cycle > tag_cycle + after_tag) stop = 1;
          if (h.u_adc.beats_played >= lock_beats || h.u_adc.file_ended) stop = 1;
        end
      join
      h.u_axil.end_split();
      for (; judged < h.u_axil.reads_done; judged++) judge(h.u_axil.reads[judged]);
      $display("[%0d] %0d reads, %0d of FSYNC_STATUS, last performed at edge %0d", h.cycle,
               judged, fsync_reads, last_cycle);

      // Report the figures
      $display("[%0d] track step read at edge %0d, frame lock at %0d, sf_tag_valid at %0d",
               h.cycle, track_cycle, lock_cycle, tag_cycle);
      if (wrong_reads > 0)
        $display("[%0d] %0d reads off the peak rotation, first %0d (quadrant_x %0d, quadrant_y %0d) and last %0d edges after sf_tag_valid",
                 h.cycle, wrong_reads, first_wrong - tag_cycle, first_wrong_value[1:0],
                 first_wrong_value[3:2], last_wrong - tag_cycle);
      h.note("lock_cycle", lock_cycle);
      h.note("tag_cycle", tag_cycle);
      h.note("wrong_reads", wrong_reads);
      if (wrong_reads > 0) h.note("first_wrong_after_tag", first_wrong - tag_cycle);

      // Check the stream
      h.check(first_step >= 0 && first_step < h.StepTrack && track_cycle >= 0, $sformatf(
              "the stream must run from before the track step into it, first step %0d, track at %0d",
              first_step, track_cycle));
      h.check(lock_cycle >= 0 && tag_cycle >= 0 && last_cycle > tag_cycle + after_tag, $sformatf(
              "no frame lock and %0d cycles of sf_tag_valid in the stream", after_tag));
      h.check(peak != 0, "peak rotation 0 on both outputs, the link shows no quadrant change");
      h.check(unlocked_reads == 0, $sformatf("frame lock lost on %0d reads", unlocked_reads));
      h.check(wrong_reads == 0, $sformatf(
              "%0d FSYNC_STATUS reads after frame lock differ from the peak rotation %h", wrong_reads,
              peak));

      // Check for no slip
      h.read(h.RegFsyncSlipCount, slips);
      h.read(h.RegFsyncStatus, status);
      $display("[%0d] FSYNC_SLIP_COUNT %0d, FSYNC_STATUS %h", h.cycle, slips, status);
      h.check(slips == 0, $sformatf("FSYNC_SLIP_COUNT %0d on a link without slips", slips));
      h.check(status[7:4] == peak, $sformatf("FSYNC_STATUS %h after the stream, peak rotation %h",
                                             status, peak));
    end
    h.finish();
  end

endmodule
