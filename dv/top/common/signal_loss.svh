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
