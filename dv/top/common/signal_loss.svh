// Loss of signal steps

  // Poll STATUS every 16 cycles until signal_lost reads lost or the file ends
  task automatic poll_signal_lost(input bit lost, output logic [31:0] status);
    do begin
      repeat (16) @(posedge h.clk);
      h.read(h.RegStatus, status);
    end while (status[3] != lost && !h.u_adc.file_ended);
  endtask

  // Note the loss and check the lock and the interrupt
  task automatic check_signal_lost(input logic [31:0] status);
    logic [31:0] irq;
    h.note("signal_lost_cycle", h.cycle);
    $display("[%0d] signal lost after %0d ADC beats, STATUS %h", h.cycle, h.u_adc.beats_played,
             status);
    h.check(!status[2], $sformatf("frame_locked with the signal lost, STATUS %h", status));
    h.read(h.RegIrqStatus, irq);
    h.check(irq[2], $sformatf("IRQ_STATUS %h without loss_of_signal", irq));
  endtask

  // Check the return, with the LLR port idle since llr_beats
  task automatic check_signal_back(input logic [31:0] status, input int llr_beats);
    h.check(!status[3], "STATUS.signal_lost still set at the end of the file");
    h.check(h.u_llr.beats == llr_beats, $sformatf(
            "%0d LLR beats while the signal was lost", h.u_llr.beats - llr_beats));
    h.note("signal_back_cycle", h.cycle);
    $display("[%0d] signal back after %0d ADC beats", h.cycle, h.u_adc.beats_played);
  endtask

  // Poll STATUS every 16 cycles to the end of the file, noting every change of frame lock and
  // of signal_lost, and check that the lock is held or taken again within relock_beats of
  // back_beat, the first beat of signal after a fade shorter than LOS_BEATS
  task automatic follow_lock(input int back_beat, input int relock_beats);
    logic [31:0] status;
    bit locked = 1'b1;
    bit lost = 1'b0;
    bit lost_seen = 1'b0;
    int unlocked = 0;
    int relocked_beat = -1;
    while (!h.u_adc.file_ended) begin
      repeat (16) @(posedge h.clk);
      h.read(h.RegStatus, status);
      if (status[2] != locked) begin
        locked = status[2];
        h.note(locked ? "relock_beat" : "unlock_beat", h.u_adc.beats_played);
        $display("[%0d] frame lock %s after %0d ADC beats, STATUS %h", h.cycle,
                 locked ? "again" : "lost", h.u_adc.beats_played, status);
        if (locked) relocked_beat = h.u_adc.beats_played;
        else unlocked++;
      end
      if (status[3] != lost) begin
        lost = status[3];
        lost_seen |= lost;
        h.note(lost ? "signal_lost_beat" : "signal_back_beat", h.u_adc.beats_played);
        $display("[%0d] signal_lost %0d after %0d ADC beats", h.cycle, lost,
                 h.u_adc.beats_played);
      end
    end
    $display("[%0d] lock lost %0d times, locked at the end %0d", h.cycle, unlocked, locked);
    h.check(!lost_seen, "STATUS.signal_lost set by a fade shorter than LOS_BEATS");
    h.check(locked, "no frame lock at the end of the file");
    if (unlocked > 0)
      h.check(relocked_beat >= 0 && relocked_beat <= back_beat + relock_beats, $sformatf(
              "frame lock again after %0d ADC beats, the bound is %0d beats after the fade (%0d)",
              relocked_beat, relock_beats, back_beat + relock_beats));
  endtask
