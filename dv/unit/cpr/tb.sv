// chd_cpr unit testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int MaxBeats = 4096;
  localparam int MaxCycles = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic ctl_dp_reset;
  commit_t ctl_dp_commit;

  `include "../cpr_common/cpr_dut.svh"

  // Stimulus and expected values
  int beat_data[MaxBeats][4*P];
  int schedule[MaxCycles][4];
  localparam int ExpectedWidth = 2 + 4 * P + 2 * P / SubBlockSymbols;
  int expected[MaxBeats][ExpectedWidth];
  int slopes[MaxBeats][2];
  int beats;
  int cycles;
  int expected_count;
  int slope_count;
  string data_dir;
  int qam_mode;
  bit loaded = 1'b0;


  initial begin
    int handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "cpr: no +data_dir");
    handle = $fopen({data_dir, "/beats.txt"}, "r");
    if (handle == 0) $fatal(1, "cpr: cannot open beats.txt");
    beats = 0;
    while (beats < MaxBeats && $fscanf(
        handle, "%d", beat_data[beats][0]
    ) == 1) begin
      for (int i = 1; i < 4 * P; i++)
      if ($fscanf(handle, "%d", beat_data[beats][i]) != 1) $fatal(1, "cpr: short beat line");
      beats++;
    end
    $fclose(handle);
    handle = $fopen({data_dir, "/schedule.txt"}, "r");
    if (handle == 0) $fatal(1, "cpr: cannot open schedule.txt");
    cycles = 0;
    while (cycles < MaxCycles && $fscanf(
        handle, "%d", schedule[cycles][0]
    ) == 1) begin
      if ($fscanf(
              handle, "%d %d %d", schedule[cycles][1], schedule[cycles][2], schedule[cycles][3]
          ) != 3)
        $fatal(1, "cpr: short schedule line");
      cycles++;
    end
    $fclose(handle);
    handle = $fopen({data_dir, "/expected.txt"}, "r");
    if (handle == 0) $fatal(1, "cpr: cannot open expected.txt");
    expected_count = 0;
    while (expected_count < MaxBeats && $fscanf(
        handle, "%d", expected[expected_count][0]
    ) == 1) begin
      for (int i = 1; i < ExpectedWidth; i++)
      if ($fscanf(handle, "%d", expected[expected_count][i]) != 1)
        $fatal(1, "cpr: short expected line");
      expected_count++;
    end
    $fclose(handle);
    handle = $fopen({data_dir, "/slopes.txt"}, "r");
    if (handle == 0) $fatal(1, "cpr: cannot open slopes.txt");
    slope_count = 0;
    while (slope_count < MaxBeats && $fscanf(
        handle, "%d", slopes[slope_count][0]
    ) == 1) begin
      if ($fscanf(handle, "%d", slopes[slope_count][1]) != 1) $fatal(1, "cpr: short slope line");
      slope_count++;
    end
    $fclose(handle);
    handle = $fopen({data_dir, "/config.txt"}, "r");
    if (handle == 0) $fatal(1, "cpr: cannot open config.txt");
    if ($fscanf(handle, "%d", qam_mode) != 1) $fatal(1, "cpr: no mode in config.txt");
    $fclose(handle);
    $display("cpr: mode %s", qam_mode ? "16QAM" : "QPSK");
    loaded = 1'b1;
    $display("cpr: %0d beats over %0d cycles, %0d expected outputs, %0d expected slopes, P = %0d",
             beats, cycles, expected_count, slope_count, P);
  end

  int cycle;
  int base_cycle;
  int out_index;
  int slope_index;
  int checks;
  int failures;
  int out_log;
  bit running;

  // Drive the schedule
  initial begin
    ctl_dp_reset  = 1'b0;
    ctl_dp_commit = '0;
    ctl_cpr_cfg   = '0;
    wait (loaded);
    ctl_cpr_cfg.mode = qam_mode != 0 ? Mode16qam : ModeQpsk;
    ctl_cpr_ctrl = '0;
    foe_cpr_valid = 1'b0;
    foe_cpr_polar = '0;
    foe_cpr_tag = '0;
    running = 1'b0;
    out_log = $fopen({data_dir, "/out.txt"}, "w");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (c == 0) begin
        base_cycle = cycle;
        running = 1'b1;
      end
      foe_cpr_valid = schedule[c][0] != 0;
      ctl_dp_reset = schedule[c][2] != 0;
      ctl_cpr_ctrl.loop_reset = schedule[c][3] != 0;
      if (foe_cpr_valid) begin
        automatic int b = schedule[c][1];
        for (int pol = 0; pol < Pols; pol++) begin
          for (int n = 0; n < P; n++) begin
            foe_cpr_polar[pol][n].mag   = 12'(beat_data[b][2*pol*P+n]);
            foe_cpr_polar[pol][n].phase = 12'(beat_data[b][2*pol*P+P+n]);
          end
        end
        foe_cpr_tag.out_beat = 16'(b);
        foe_cpr_tag.in_beat  = 16'(b ^ 16'h3c3c);
      end
      if (c % 500 == 0) $display("cpr: cycle %0d, %0d outputs checked", c, out_index);
    end
    @(negedge clk);
    foe_cpr_valid = 1'b0;
    ctl_dp_reset  = 1'b0;
    repeat (4) @(posedge clk);
    $fclose(out_log);
    $display("cpr: %0d of %0d outputs and %0d of %0d slopes seen, %0d checks, %0d failures",
             out_index, expected_count, slope_index, slope_count, checks, failures);
    if (out_index != expected_count || slope_index != slope_count) begin
      failures++;
      $error("cpr: missing outputs or slopes");
    end
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $error("cpr: test failed");
    $finish;
  end

  // Compare outputs and slopes with the model
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      out_index <= 0;
      slope_index <= 0;
      checks <= 0;
      failures <= 0;
    end else begin
      automatic int new_checks = 0;
      automatic int new_failures = 0;
      cycle <= cycle + 1;
      if (ctl_dp_reset && (cpr_fsync_valid || cpr_foe_valid)) begin
        new_failures++;
        $error("cpr: output valid during soft reset");
      end
      if (cpr_foe_valid) begin
        if (slope_index >= slope_count) begin
          new_failures++;
          $error("cpr: unexpected slope at cycle %0d", cycle - base_cycle);
        end else if (cycle - base_cycle != slopes[slope_index][0]
                     || cpr_foe_slope != 16'(slopes[slope_index][1])
                     || cpr_ctl_status.phase_slope != cpr_foe_slope) begin
          new_failures++;
          $error("cpr: slope %0d at cycle %0d is %0d, expected %0d at cycle %0d", slope_index,
                 cycle - base_cycle, cpr_foe_slope, slopes[slope_index][1], slopes[slope_index][0]);
        end
        new_checks++;
        slope_index <= slope_index + 1;
      end
      if (cpr_fsync_valid) begin
        automatic int mismatches = 0;
        if (out_index >= expected_count) begin
          new_failures++;
          $error("cpr: unexpected output at cycle %0d", cycle - base_cycle);
        end else begin
          if (cycle - base_cycle != expected[out_index][0]) mismatches++;
          if (int'(cpr_fsync_tag.out_beat) != expected[out_index][1]) mismatches++;
          if (cpr_fsync_tag.in_beat != (cpr_fsync_tag.out_beat ^ 16'h3c3c)) mismatches++;
          for (int pol = 0; pol < Pols; pol++) begin
            for (int n = 0; n < P; n++) begin
              if (int'(cpr_fsync_symbol[pol][n].re) != expected[out_index][2+2*pol*P+n]
                  || int'(cpr_fsync_symbol[pol][n].im) != expected[out_index][2+2*pol*P+P+n])
                mismatches++;
            end
            for (int b = 0; b < P / SubBlockSymbols; b++) begin
              if (int'(cpr_fsync_marginal[pol][b])
                  != expected[out_index][2+4*P+pol*P/SubBlockSymbols+b])
                mismatches++;
            end
          end
          if (mismatches != 0) begin
            new_failures++;
            $error(
                "cpr: output %0d (beat %0d, cycle %0d) has %0d mismatches, expected beat %0d at cycle %0d",
                out_index, int'(cpr_fsync_tag.out_beat), cycle - base_cycle, mismatches,
                expected[out_index][1], expected[out_index][0]);
          end
        end
        log_symbols(out_log, cycle - base_cycle);
        new_checks++;
        out_index <= out_index + 1;
      end
      checks   <= checks + new_checks;
      failures <= failures + new_failures;
    end
  end

  // Cycle watchdog
  initial begin
    repeat (MaxCycles + 1000) @(posedge clk);
    $fatal(1, "cpr: watchdog expired");
  end

endmodule
