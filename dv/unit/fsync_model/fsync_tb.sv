// Frame synchronizer testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int SymbolBits = Pols * P * $bits(symbol_t);
  localparam int FlagBits = Pols * P / SubBlockSymbols;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  commit_t ctl_dp_commit = '0;

  `include "fsync_dut.svh"

  always #1 clk = !clk;

  `include "../model_common/params.svh"

  int singularity_pulses = 0;
  int lock_cycle = -1;
  int cycle = 0;
  int dump_handle;
  int beats_out = 0;
  logic ever_locked = 1'b0;
  int beats_in = 0;
  int lock_checks = 0;
  int last_sf_tag = -1;
  int drop_checks = 0;
  logic dropped = 1'b0;
  int drop_in_beat = -1;
  logic clear_edge = 1'b0;
  logic clear_checked = 1'b0;
  int clear_checks = 0;

  // Allow for the detector pipeline and the tracker register after the second word.
  localparam int LockSlack = 16;

  // Watch the outputs every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (fsync_mimo_singularity) singularity_pulses++;
      if (cpr_fsync_valid && !ctl_dp_reset) beats_in++;
      if (!fsync_ctl_status.locked && ever_locked && !dropped && params["drop_beat"] >= 0) begin
        dropped <= 1'b1;
        drop_in_beat <= beats_in;
        $display("tb: lock dropped after %0d input beats", beats_in);
        drop_checks++;
        if (beats_in < params["drop_beat"] || beats_in > params["drop_beat"] + LockSlack) begin
          errors++;
          $error("lock dropped after %0d input beats, due from beat %0d", beats_in,
                 params["drop_beat"]);
        end
      end
      if (fsync_ctl_status.locked && !ever_locked) begin
        ever_locked <= 1'b1;
        lock_cycle  <= cycle;
        $display("tb: lock at cycle %0d after %0d input beats, swapped %0d, quadrants %0d %0d",
                 cycle, beats_in, int'(fsync_ctl_status.swapped), int'(fsync_ctl_status.quadrant_x),
                 int'(fsync_ctl_status.quadrant_y));
        lock_checks++;
        if (beats_in < params["lock_beat"] || beats_in > params["lock_beat"] + LockSlack) begin
          errors++;
          $error("lock after %0d input beats, due from beat %0d of the second superframe",
                 beats_in, params["lock_beat"]);
        end
      end
      if (ctl_fsync_ctrl.counter_clear) begin
        clear_edge <= 1'b1;
        $display("tb: counter clear with slips %0d, pilots %0d, pilot errors %0d",
                 int'(fsync_ctl_status.slip_count), int'(fsync_ctl_status.pilot_count),
                 int'(fsync_ctl_status.pilot_error_count));
        check(fsync_ctl_status.slip_count > 0 && fsync_ctl_status.pilot_count > 0
              && fsync_ctl_status.pilot_error_count > 0, "nothing counted before the clear");
      end
      if (clear_edge && !clear_checked) begin
        clear_checked <= 1'b1;
        clear_checks++;
        check(fsync_ctl_status.slip_count == 0 && fsync_ctl_status.pilot_count == 0
              && fsync_ctl_status.pilot_error_count == 0, "counters not zero after the clear");
      end
      // Log beats counted after clear
      if (fsync_llr_valid) begin
        if (fsync_llr_sf_start) last_sf_tag <= fsync_llr_tag.out_beat;
        $fdisplay(dump_handle, "%0d %h %h %h %h %h %0d", fsync_llr_sf_start,
                  int'(fsync_llr_tag.out_beat), fsync_llr_mask, fsync_llr_pilot,
                  fsync_llr_reference,
                  fsync_llr_symbol, clear_edge);
        beats_out++;
      end
      if (ctl_dp_reset && fsync_llr_valid) begin
        errors++;
        $error("output valid during soft reset");
      end
    end
  end

  // Delay line fill after reset
  int steps_since_reset = 0;
  int reset_edges = 0;
  int fill_checks = 0;
  int unknown_outputs = 0;
  logic filled = 1'b0;
  logic step_q = 1'b0;
  always @(posedge clk) begin
    if (params_ready) begin
      if (!rst_n) begin
        if (reset_edges > 0 && fsync_llr_valid !== 1'b0) begin
          errors++;
          $error("output valid %b during reset", fsync_llr_valid);
        end
        reset_edges <= reset_edges + 1;
      end else if ($isunknown(fsync_llr_valid) || (fsync_llr_valid && $isunknown(fsync_llr_sf_start))) begin
        // Count each unknown output once and report the first
        if (unknown_outputs == 0)
          $error("unknown valid %b or superframe start %b at cycle %0d", fsync_llr_valid,
                 fsync_llr_sf_start, cycle);
        unknown_outputs <= unknown_outputs + 1;
      end
      if (!rst_n || ctl_dp_reset) begin
        steps_since_reset <= 0;
        filled <= 1'b0;
        step_q <= 1'b0;
      end else begin
        if (fsync_llr_valid === 1'b1 && !filled) begin
          filled <= 1'b1;
          fill_checks++;
          if (steps_since_reset != params["look_ahead"] + 1) begin
            errors++;
            $error("first output after reset in step %0d, the delay line holds %0d beats",
                   steps_since_reset, params["look_ahead"]);
          end
        end
        if (filled && fsync_llr_valid !== step_q) begin
          errors++;
          $error("output valid %b in cycle %0d after input valid %b", fsync_llr_valid, cycle,
                 step_q);
        end
        if (cpr_fsync_valid) steps_since_reset <= steps_since_reset + 1;
        step_q <= cpr_fsync_valid;
      end
    end
  end

  initial begin
    int stimulus;
    int valid;
    int in_beat;
    int out_beat;
    logic [SymbolBits-1:0] value;
    logic [FlagBits-1:0] flags;
    int total;
    int status_handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "missing +data_dir");
    read_params();
    params_ready = 1'b1;
    total = params["cycles"];
    ctl_fsync_cfg.mode = mode_t'(params["mode"]);
    ctl_fsync_cfg.diff_decode = params["diff"][0];
    ctl_fsync_cfg.detect_threshold = 6'(params["threshold"]);
    ctl_fsync_cfg.missing_limit = 4'(params["missing_limit"]);
    stimulus = $fopen({data_dir, "/stimulus.hex"}, "r");
    dump_handle = $fopen({data_dir, "/dump.txt"}, "w");
    if (stimulus == 0 || dump_handle == 0) $fatal(1, "cannot open the data files in %s", data_dir);
    $display("tb: P = %0d, %0d cycles of stimulus", P, total);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (cycle = 0; cycle < total; cycle++) begin
      if ($fscanf(stimulus, "%h %h %h %h %h\n", valid, in_beat, out_beat, flags, value) != 5) begin
        $fatal(1, "stimulus line %0d unreadable", cycle);
      end
      ctl_dp_reset <= (params["reset_cycle"] >= 0) && (cycle >= params["reset_cycle"])
          && (cycle < params["reset_cycle"] + params["reset_cycles"]);
      if (params["hard_reset_cycle"] >= 0 && cycle == params["hard_reset_cycle"]) begin
        rst_n <= 1'b0;
        $display("tb: reset at cycle %0d", cycle);
      end
      if (params["hard_reset_cycle"] >= 0
          && cycle == params["hard_reset_cycle"] + params["hard_reset_cycles"]) begin
        rst_n <= 1'b1;
        $display("tb: reset released at cycle %0d", cycle);
      end
      ctl_fsync_ctrl.search_restart <= (cycle == params["restart_cycle"]);
      ctl_fsync_ctrl.counter_clear <= (cycle == params["clear_cycle"]);
      ctl_dp_commit <= '0;
      if (cycle == params["commit_cycle"]) begin
        ctl_dp_commit.request <= 1'b1;
        ctl_dp_commit.out_beat <= 16'(params["commit_beat"]);
        ctl_fsync_cfg.diff_decode <= 1'b1;
        $display("tb: commit of differential decoding for beat %0d in cycle %0d",
                 params["commit_beat"], cycle);
      end
      cpr_fsync_valid <= valid[0];
      cpr_fsync_tag.in_beat <= 16'(in_beat);
      cpr_fsync_tag.out_beat <= 16'(out_beat);
      cpr_fsync_symbol <= value;
      cpr_fsync_marginal <= flags;
      if (cycle % 2000 == 0) begin
        $display("tb: cycle %0d of %0d, locked %0d, slips %0d, pilots %0d, pilot errors %0d",
                 cycle, total, int'(fsync_ctl_status.locked), int'(fsync_ctl_status.slip_count),
                 int'(fsync_ctl_status.pilot_count), int'(fsync_ctl_status.pilot_error_count));
      end
      if (cycle == params["reset_cycle"] + params["reset_cycles"] && params["reset_cycle"] >= 0) begin
        $display("tb: soft reset released at cycle %0d", cycle);
      end
      @(posedge clk);
    end
    cpr_fsync_valid <= 1'b0;
    repeat (4) @(posedge clk);
    $fclose(dump_handle);
    status_handle = $fopen({data_dir, "/status.txt"}, "w");
    $fdisplay(status_handle, "%0d %0d %0d %0d %0d %0d %0d %0d", int'(fsync_ctl_status.sf_out_beat),
              int'(fsync_ctl_status.sf_in_beat), int'(fsync_ctl_status.sf_tag_valid), last_sf_tag,
              int'(fsync_ctl_status.slip_count), int'(fsync_ctl_status.pilot_count),
              int'(fsync_ctl_status.pilot_error_count), drop_in_beat);
    $fclose(status_handle);

    $display(
        "tb: %0d output beats, %0d singularity pulses, slip count %0d, pilots %0d, pilot errors %0d",
        beats_out, singularity_pulses, int'(fsync_ctl_status.slip_count),
        int'(fsync_ctl_status.pilot_count),
        int'(fsync_ctl_status.pilot_error_count));
    if (params["drop_beat"] >= 0) begin
      check(drop_checks == 1 && !fsync_ctl_status.locked,
            "lock not dropped after the missing words");
      check(lock_checks == 1, "lock time not checked");
    end
    $display("tb: %0d fills of the delay line checked, %0d unknown outputs", fill_checks,
             unknown_outputs);
    check(fill_checks >= 1 + (params["reset_cycle"] >= 0) + (params["hard_reset_cycle"] >= 0),
          "a fill of the delay line after reset not seen");
    check(unknown_outputs == 0, "unknown valid or superframe start at the output");
    if (params["clear_cycle"] >= 0) begin
      check(clear_checks == 1, "counters not checked after the clear");
    end
    if (params["expect_lock"] != 0) begin
      check(fsync_ctl_status.locked, "not locked at the end");
      check(fsync_ctl_status.word_found, "word not found at the end");
      check(fsync_ctl_status.swapped == params["expect_swapped"][0], "swap flag differs");
      check(int'(fsync_ctl_status.slip_count) == params["expect_slips"], $sformatf(
            "slip count %0d, expected %0d", int'(fsync_ctl_status.slip_count),
            params["expect_slips"]));
      check(int'(fsync_ctl_status.quadrant_x) == params["expect_quadrant_x"], "quadrant X differs");
      check(int'(fsync_ctl_status.quadrant_y) == params["expect_quadrant_y"], "quadrant Y differs");
      check(fsync_ctl_status.sf_tag_valid, "superframe tag not valid");
      check(!fsync_ctl_status.singularity, "singularity reported");
      check(singularity_pulses == 0, "singularity pulse while both words differ");
      check(fsync_ctl_status.pilot_count > 0, "no pilots counted");
      check(lock_checks > 0, "lock time not checked");
    end
    if (params["expect_singularity"] != 0) begin
      check(!ever_locked, "locked on one word");
      check(singularity_pulses > 0, "no singularity pulse");
      check(fsync_ctl_status.singularity, "singularity status low");
    end
    if (dut.u_fsync_chk.failures > 0) begin
      errors += dut.u_fsync_chk.failures;
      $display("tb: %0d assertion failures in the bound checker", dut.u_fsync_chk.failures);
    end
    finish_test();
  end

endmodule
