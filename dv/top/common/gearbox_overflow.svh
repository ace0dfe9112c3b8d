// Gearbox overflow run at full rate

  localparam int StepFrame = 5;
  localparam int StepTrack = 6;

  // One superframe to the next start and the ring loop budget of two
  localparam int RingBeats = 3 * 8192 / SymbolsPerBeat;

  // Wait for RDE after a lock and note its offset
  task automatic wait_rings(output bit running, output int offset);
    logic [31:0] rings, noise;
    int lock_beat = h.u_adc.beats_played;
    h.wait_rde(RingBeats, "frame lock", rings, noise);
    running = h.rde_running(rings, noise);
    offset  = int'(rings[24:8]);
    if (running) begin
      $display("[%0d] RDE on %0d ADC beats after lock, ring offset %0d", h.cycle,
               h.u_adc.beats_played - lock_beat, offset);
      h.note("rde_beat", h.u_adc.beats_played);
      h.note("offset_after", offset);
    end
  endtask

  // Run the chain through its overflows, following the RDE rings as well in 16QAM
  task automatic run_overflows(input bit follow_rings);
    bit locked;
    logic [31:0] status, tr_status, count, irq, rings, noise;
    int last_count;
    int last_step;
    int relock_beats;
    int overflows;
    int relocks;
    int drop_beat;
    int offset;
    int offset_before;
    bit waiting_relock;
    bit rde_seen;

    relock_beats = int'(h.setting("relock_beats", 3000));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Check no overflow yet
      h.read(h.RegIrqStatus, irq);
      h.note("irq_at_lock", irq);
      h.read(h.RegTrOverflowCount, count);
      last_count = int'(count[15:0]);
      h.note("overflow_count_at_lock", last_count);
      last_step = StepTrack;
      overflows = 0;
      relocks = 0;
      waiting_relock = 0;
      if (follow_rings) wait_rings(rde_seen, offset_before);

      // Poll gearbox, sequencer and rings
      while (!h.u_adc.file_ended) begin
        repeat (32) @(posedge h.clk);
        // Read the step, the flag and then the count, because a drop can fall between two
        // reads of one poll. Whatever an earlier read shows is then in the later ones.
        h.read(h.RegStatus, status);
        h.read(h.RegTrStatus, tr_status);
        h.read(h.RegTrOverflowCount, count);
        if (follow_rings) begin
          h.read_rings(rings, noise);
          offset = int'(rings[24:8]);
        end

        // Check flag against counter
        h.check(int'(count[15:0]) >= last_count, $sformatf(
                "TR_OVERFLOW_COUNT fell from %0d to %0d", last_count, count[15:0]));
        h.check(!tr_status[1] || count[15:0] != 0, $sformatf(
                "TR_STATUS.overflow %0d with TR_OVERFLOW_COUNT %0d", tr_status[1], count[15:0]));
        h.check(last_count == 0 || tr_status[1], $sformatf(
                "TR_STATUS.overflow %0d after TR_OVERFLOW_COUNT %0d", tr_status[1], last_count));
        if (int'(count[15:0]) != last_count) begin
          h.check(int'(count[15:0]) == last_count + 1, $sformatf(
                  "TR_OVERFLOW_COUNT jumped from %0d to %0d", last_count, count[15:0]));
          h.check(!waiting_relock, "a second overflow before the first was resolved");
          overflows++;
          drop_beat = h.u_adc.beats_played;
          waiting_relock = 1;
          h.note("overflow_beat", drop_beat);
          if (follow_rings) begin
            $display("[%0d] gearbox overflow %0d after %0d ADC beats, STATUS %h, MIMO_RDE %h",
                     h.cycle, count[15:0], drop_beat, status, rings);

            // Check the estimate cleared with the overflow
            h.check(rings[2:0] == 3'b000 && !noise[17], $sformatf(
                    "estimate still valid after the overflow: MIMO_RDE %h, LLR_NOISE %h", rings,
                    noise));
            h.check(rde_seen, "no RDE before the overflow");
            h.note("offset_before", offset_before);
          end else begin
            $display("[%0d] gearbox overflow %0d after %0d ADC beats, STATUS %h", h.cycle,
                     count[15:0], drop_beat, status);
          end
          last_count = int'(count[15:0]);
        end

        // Check the rings stay on CMA until a fresh estimate
        if (follow_rings) begin
          if (waiting_relock) begin
            h.check(!rings[2] && !noise[17], $sformatf(
                    "estimate valid before frame lock again: MIMO_RDE %h, LLR_NOISE %h", rings,
                    noise));
          end else if (h.rde_running(rings, noise)) begin
            rde_seen = 1;
            offset_before = offset;
          end
        end

        // Follow the sequencer
        if (int'(status[6:4]) != last_step) begin
          $display("[%0d] step %0d after %0d ADC beats", h.cycle, status[6:4],
                   h.u_adc.beats_played);
          if (last_step == StepTrack) begin
            h.check(waiting_relock, $sformatf(
                    "track left for step %0d without an overflow", status[6:4]));
            h.check(int'(status[6:4]) == StepFrame, $sformatf(
                    "overflow sent the sequencer to step %0d, not the frame step", status[6:4]));
            h.note("unlock_beat", h.u_adc.beats_played);
          end
          if (int'(status[6:4]) == StepTrack && waiting_relock) begin
            relocks++;
            waiting_relock = 0;
            h.note("relock_beat", h.u_adc.beats_played);
            $display("[%0d] frame lock again %0d ADC beats after the overflow", h.cycle,
                     h.u_adc.beats_played - drop_beat);
            if (follow_rings) wait_rings(rde_seen, offset_before);
          end
          last_step = int'(status[6:4]);
        end
        if (waiting_relock && h.u_adc.beats_played > drop_beat + relock_beats) begin
          h.check(0, $sformatf("no frame lock within %0d ADC beats of the overflow", relock_beats));
          waiting_relock = 0;
        end
      end

      $display("[%0d] %0d overflows, %0d re-acquisitions", h.cycle, overflows, relocks);
      h.check(overflows >= 1, "no gearbox overflow seen");
      h.read(h.RegIrqStatus, irq);
      h.check(irq[1], $sformatf("IRQ_STATUS %h without gearbox_overflow", irq));
      h.note("irq_status", irq);
    end
    h.end_chain();
    h.note_register("status", h.RegStatus);
    h.note_register("tr_status", h.RegTrStatus);
    h.note_register("tr_slip_count", h.RegTrSlipCount);
    h.note_register("tr_overflow_count", h.RegTrOverflowCount);
    h.finish();
  endtask
