// Singular equalizer and re-seed

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam logic [15:0] RegSingularityCount = 16'h0414;
  localparam int StepClock = 2;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    bit locked;
    bit merged;
    bit parted;
    logic [31:0] status, count, irq, at_end;
    int same_first, same_end, lock_beats, last_step;

    same_first = int'(h.setting("same_first_beat", 0));
    same_end = int'(h.setting("same_end_beat", 0));
    lock_beats = int'(h.setting("lock_beats", 9000));
    h.watchdog_limit = h.setting("watchdog_cycles", 40000);
    h.u_adc.open_files(h.data_path("adc.hex"), h.own_path("adc_log.txt"));
    h.u_llr.open_file(h.own_path("llr.txt"));
    h.u_llr.expect_mode(ModeQpsk);
    h.u_adc.set_pace(chd_tb_pkg::PaceEvery);

    // Start acquisition
    $display("[%0d] reset", h.cycle);
    h.hard_reset();
    fork
      h.u_adc.play(1 << 30);
    join_none
    h.setup_fixed_cd(int'(h.setting("cd_ps_nm", 0)), ModeQpsk, 0);

    // Follow steps and re-seeds
    locked = 0;
    merged = 0;
    parted = 0;
    last_step = -1;
    while (!locked && h.u_adc.beats_played < lock_beats && !h.u_adc.file_ended) begin
      repeat (32) @(posedge h.clk);
      h.read(h.RegStatus, status);
      h.read(RegSingularityCount, count);
      if (int'(status[6:4]) != last_step) begin
        last_step = int'(status[6:4]);
        $display("[%0d] step %0d after %0d ADC beats, %0d re-seeds", h.cycle, last_step,
                 h.u_adc.beats_played, count[15:0]);
      end
      if (!merged && h.u_adc.beats_played >= same_first) begin
        merged = 1;
        $display("[%0d] both polarizations carry X, step %0d, %0d re-seeds", h.cycle, status[6:4],
                 count[15:0]);
        h.check(int'(status[6:4]) > StepClock, $sformatf(
                "still in step %0d when both polarizations carry X", status[6:4]));
        h.note("count_at_merging", count[15:0]);
      end
      if (!parted && h.u_adc.beats_played >= same_end) begin
        parted = 1;
        $display("[%0d] polarizations part, step %0d, %0d re-seeds", h.cycle, status[6:4],
                 count[15:0]);
        h.note("count_at_parting", count[15:0]);
      end
      if (status[2]) begin
        locked = 1;
        h.check(parted, $sformatf(
                "frame lock after %0d ADC beats, while both carry X", h.u_adc.beats_played));
        $display("[%0d] frame lock after %0d ADC beats, %0d re-seeds", h.cycle,
                 h.u_adc.beats_played, count[15:0]);
        h.note("count_at_lock", count[15:0]);
        h.note("lock_beat", h.u_adc.beats_played);
      end
    end
    h.check(locked, $sformatf("no frame lock within %0d ADC beats", lock_beats));

    h.end_chain();
    h.read(RegSingularityCount, at_end);
    h.note("count_at_end", at_end[15:0]);
    h.read(h.RegIrqStatus, irq);
    h.check(irq[4], $sformatf("IRQ_STATUS %h without singularity", irq));
    h.finish();
  end

endmodule
