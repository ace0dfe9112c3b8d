// Performance cases at the product size

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam logic [15:0] RegSeqCd = 16'h0030;
  localparam logic [15:0] RegStepBeats = 16'h0080;
  localparam logic [15:0] RegAcqBeats = 16'h0098;
  localparam int PollCycles = 64;
  localparam int StepCount = 6;

  string folder;
  process player;
  bit stopped;

  // Read an integer setting
  function automatic longint case_setting(input string key, input longint fallback);
    int file;
    string name;
    longint value;
    file = $fopen({folder, "/settings.txt"}, "r");
    if (file == 0) $fatal(1, "perf: no settings in %s", folder);
    while ($fscanf(file, "%s %d\n", name, value) == 2) begin
      if (name == key) begin
        $fclose(file);
        return value;
      end
    end
    $fclose(file);
    return fallback;
  endfunction

  // Record a named value
  task automatic note(input string name, input longint value);
    int file = $fopen({folder, "/notes.txt"}, "a");
    $fwrite(file, "%s %0d\n", name, value);
    $fclose(file);
  endtask

  task automatic note_register(input string name, input logic [15:0] address);
    logic [31:0] value;
    h.read(address, value);
    note(name, value);
  endtask

  // Start the case samples
  task automatic start_player();
    h.u_adc.open_files({folder, "/adc.hex"}, {folder, "/adc_log.txt"});
    fork
      begin
        player = process::self();
        h.u_adc.play(1 << 30);
      end
    join_none
    #0;
  endtask

  // Stop the player between edges, so no beat is presented twice.
  task automatic stop_player();
    @(negedge h.clk);
    if (player != null) player.kill();
    h.u_adc.drive_idle();
    h.u_adc.close_files();
  endtask

  // Program and restart acquisition
  task automatic configure();
    mode_t mode = mode_t'(case_setting("mode", 0));
    bit diff_decode = case_setting("diff_decode", 0) != 0;
    bit cd_scan = case_setting("cd_scan", 0) != 0;
    int cd_ps_nm = int'(case_setting("cd_ps_nm", 0));
    int fe_gain = int'(case_setting("fe_gain", 512));

    h.write(h.RegCdFixed, 32'(cd_ps_nm) & 32'hFFFF);
    h.write(h.RegMode, {30'b0, diff_decode, mode});
    for (int lane = 0; lane < Lanes; lane++) h.write(h.RegFeGainXi + 16'(4 * lane), 32'(fe_gain));
    h.write(h.RegFoeControl, 32'(case_setting("foe_control", 32'h0874)));
    if (case_setting("los_threshold", -1) >= 0) begin
      h.write(h.RegLosThreshold, 32'(case_setting("los_threshold", 0)));
    end
    h.write(h.RegCommand, 32'h1);
    h.write(h.RegSeqControl, cd_scan ? 32'h0000_0031 : 32'h0000_0033);
    h.write(h.RegCommand, 32'h2);
    $display("[%0d] perf: mode %0d, differential %0d, %s", h.cycle, mode, diff_decode,
             cd_scan ? "CD scan" : $sformatf("dispersion fixed at %0d ps/nm", cd_ps_nm));
  endtask

  // Record step counts at lock
  task automatic note_lock();
    logic [31:0] value;
    note("lock_beat", h.u_adc.beats_played);
    note("lock_cycle", h.cycle);
    for (int step = 0; step < StepCount; step++) begin
      h.read(RegStepBeats + 16'(4 * step), value);
      note($sformatf("step_beats_%0d", step + 1), value);
    end
    h.read(RegAcqBeats, value);
    note("acq_beats", value);
    $display("[%0d] perf: frame lock after %0d ADC beats, ACQ_BEATS %0d", h.cycle,
             h.u_adc.beats_played, value);
    note_register("seq_cd", RegSeqCd);
    note_register("fsync_status_at_lock", h.RegFsyncStatus);
    note_register("tr_slip_count_at_lock", h.RegTrSlipCount);
    note_register("fsync_slip_count_at_lock", h.RegFsyncSlipCount);
  endtask

  // Follow the sequencer
  task automatic follow();
    logic [31:0] status, snr, value;
    int lock_beats = int'(case_setting("lock_beats", 20000));
    int judge_beats = int'(case_setting("judge_beats", 0));
    int stop_superframes = int'(case_setting("stop_superframes", 0));
    bit expect_loss = case_setting("expect_loss", 0) != 0;
    int last_step = -1;
    bit locked = 0;
    bit locked_once = 0;
    bit lost = 0;
    bit back = 0;
    int armed_beat = 0;
    int superframes_at_lock = 0;
    int superframes_seen = h.u_llr.superframes;
    logic [31:0] slips_seen = '0;

    stopped = 0;
    while (!h.u_adc.file_ended) begin
      repeat (PollCycles) @(posedge h.clk);
      h.read(h.RegStatus, status);

      // Report every step entered
      if (int'(status[6:4]) != last_step) begin
        last_step = int'(status[6:4]);
        note("step", last_step);
        note("step_beat", h.u_adc.beats_played);
        $display("[%0d] perf: step %0d after %0d ADC beats", h.cycle, last_step,
                 h.u_adc.beats_played);
      end

      // Mark signal loss and return
      if (status[3] && !lost) begin
        lost = 1;
        note("signal_lost_beat", h.u_adc.beats_played);
        note("signal_lost_cycle", h.cycle);
        $display("[%0d] perf: signal lost", h.cycle);
      end
      if (lost && !back && !status[3]) begin
        back = 1;
        armed_beat = h.u_adc.beats_played;
        note("signal_back_beat", h.u_adc.beats_played);
        note("signal_back_cycle", h.cycle);
        $display("[%0d] perf: signal back after %0d ADC beats", h.cycle, h.u_adc.beats_played);
      end

      // Track lock once armed
      if (!expect_loss || back) begin
        if (status[2] && !locked) begin
          locked = 1;
          if (!locked_once) begin
            locked_once = 1;
            superframes_at_lock = h.u_llr.superframes;
            note_lock();
          end else begin
            note("relock_beat", h.u_adc.beats_played);
          end
        end
        if (!status[2] && locked) begin
          locked = 0;
          note("lock_lost_beat", h.u_adc.beats_played);
          $display("[%0d] perf: frame lock lost, STATUS %h", h.cycle, status);
        end
        if (!locked_once && h.u_adc.beats_played - armed_beat > lock_beats) begin
          note("no_lock_beat", h.u_adc.beats_played);
          $display("[%0d] perf: no frame lock within %0d ADC beats", h.cycle, lock_beats);
          break;
        end
      end

      // Note every change of the slip count
      if (locked_once) begin
        h.read(h.RegFsyncSlipCount, value);
        if (value != slips_seen) begin
          slips_seen = value;
          note("fsync_slip_seen", longint'(value));
          note("fsync_slip_cycle", h.cycle);
        end
      end

      // Judge at the bound, with the player stopped after exactly that many beats
      if (judge_beats > 0 && (!expect_loss || back) &&
          h.u_adc.beats_played - armed_beat >= judge_beats - 2 * PollCycles) begin
        while (h.u_adc.beats_played - armed_beat <= judge_beats && !h.u_adc.file_ended) begin
          @(posedge h.clk);
        end
        if (h.u_adc.file_ended) break;
        note("judge_cycle", h.cycle);
        stop_player();
        stopped = 1;
        note("judge_beat", longint'(h.u_adc.beats_played) - 1);
        h.read(h.RegStatus, status);
        note("judge_status", longint'(status));
        for (int step = 0; step < StepCount; step++) begin
          h.read(RegStepBeats + 16'(4 * step), value);
          note($sformatf("judge_step_beats_%0d", step + 1), longint'(value));
        end
        $display("[%0d] perf: STATUS %h after %0d ADC beats", h.cycle, status,
                 h.u_adc.beats_played - 1);
        break;
      end

      // Read the SNR per superframe
      if (locked_once && h.u_llr.superframes != superframes_seen) begin
        superframes_seen = h.u_llr.superframes;
        h.read(h.RegMonSnr, snr);
        note("mon_snr", snr[15:0]);
        note("mon_snr_cycle", h.cycle);
        h.read(h.RegMonInputSnr, snr);
        note("mon_input_snr", snr[15:0]);
        note("mon_snr_beat", h.u_adc.beats_played);
      end
      if (locked_once && stop_superframes > 0 &&
          h.u_llr.superframes - superframes_at_lock >= stop_superframes) begin
        break;
      end
    end
  endtask

  // Run one case
  task automatic run_case();
    int mismatches;
    int notes;
    bit cold = case_setting("cold", 1) != 0;
    int duty = int'(case_setting("duty_percent", 100));

    $display("[%0d] perf: case %s", h.cycle, folder);

    // Start the notes afresh, because the simulator can restart a run from its beginning.
    notes = $fopen({folder, "/notes.txt"}, "w");
    $fclose(notes);
    h.u_llr.open_file({folder, "/llr.txt"});
    h.u_llr.expect_mode(mode_t'(case_setting("mode", 0)));
    h.u_adc.set_pace(duty < 100 ? chd_tb_pkg::PaceDuty : chd_tb_pkg::PaceEvery, duty);
    mismatches = h.u_llr.mismatches;
    note("case_cycle", h.cycle);
    if (cold) begin
      h.u_llr.restart();
      h.hard_reset();
      start_player();
      configure();
    end else begin
      start_player();
    end
    follow();

    // Drain and record counters
    if (!stopped) stop_player();
    repeat (4 * SymbolsPerBeat + 600) @(posedge h.clk);
    h.u_llr.close_file();
    note("beats_played", h.u_adc.beats_played);
    note("end_cycle", h.cycle);
    note_register("tr_slip_count", h.RegTrSlipCount);
    note_register("tr_overflow_count", h.RegTrOverflowCount);
    note_register("fsync_slip_count", h.RegFsyncSlipCount);
    note_register("fsync_status", h.RegFsyncStatus);
    note_register("irq_status", h.RegIrqStatus);
    note_register("status", h.RegStatus);
    note_register("seq_cd_end", RegSeqCd);
    note_register("mon_snr_end", h.RegMonSnr);
    note("llr_mismatches", h.u_llr.mismatches - mismatches);
    h.check(h.u_llr.mismatches == mismatches,
            $sformatf("%s: %0d LLR framing mismatches", folder, h.u_llr.mismatches - mismatches));
    $display("[%0d] perf: case done after %0d ADC beats", h.cycle, h.u_adc.beats_played);
  endtask

  initial begin
    int list;
    int cases;

    cases = 0;
    h.watchdog_limit = h.setting("watchdog_cycles", 400000);
    list = $fopen(h.data_path("cases.txt"), "r");
    if (list == 0) $fatal(1, "perf: no cases.txt");
    while ($fscanf(list, "%s\n", folder) == 1) begin
      run_case();
      cases++;
    end
    $fclose(list);
    h.check(cases > 0, "no case in cases.txt");
    $display("perf: %0d cases done", cases);
    h.finish();
  end

endmodule
