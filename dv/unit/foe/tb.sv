// chd_foe unit testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int MaxBeats = (P == 16) ? 40960 : 8192;
  localparam int MaxCycles = (P == 16) ? 49152 : 16384;
  localparam int Latency = 19;
  localparam int SlopeDelay = 40 + $clog2(P / 8);
  localparam int CoarseLatency = 45 + $clog2(2 * P);
  localparam int Columns = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic ctl_dp_reset;
  commit_t ctl_dp_commit;
  foe_cfg_t ctl_foe_cfg;
  foe_ctrl_t ctl_foe_ctrl;
  logic mimo_foe_valid;
  symbol_t [Pols-1:0][P-1:0] mimo_foe_symbol;
  beat_tag_t mimo_foe_tag;
  logic cpr_foe_valid;
  logic signed [15:0] cpr_foe_slope;
  freq_t foe_cdc_freq;
  logic foe_cpr_valid;
  polar_t [Pols-1:0][P-1:0] foe_cpr_polar;
  beat_tag_t foe_cpr_tag;
  foe_status_t foe_ctl_status;

  chd_foe #(
      .SymbolsPerBeat(P)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_dp_reset   (ctl_dp_reset),
      .ctl_dp_commit  (ctl_dp_commit),
      .ctl_foe_cfg    (ctl_foe_cfg),
      .ctl_foe_ctrl   (ctl_foe_ctrl),
      .mimo_foe_valid (mimo_foe_valid),
      .mimo_foe_symbol(mimo_foe_symbol),
      .mimo_foe_tag   (mimo_foe_tag),
      .cpr_foe_valid  (cpr_foe_valid),
      .cpr_foe_slope  (cpr_foe_slope),
      .foe_cdc_freq   (foe_cdc_freq),
      .foe_cpr_valid  (foe_cpr_valid),
      .foe_cpr_polar  (foe_cpr_polar),
      .foe_cpr_tag    (foe_cpr_tag),
      .foe_ctl_status (foe_ctl_status)
  );

  // Stimulus files
  int beat_data[MaxBeats][4*P];
  longint schedule[MaxCycles][Columns];
  int beats;
  int cycles;
  string data_dir;

  initial begin
    int handle;
    int code;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "foe: no +data_dir");
    handle = $fopen({data_dir, "/beats.txt"}, "r");
    if (handle == 0) $fatal(1, "foe: cannot open beats.txt");
    beats = 0;
    while (!$feof(
        handle
    ) && beats < MaxBeats) begin
      code = $fscanf(handle, "%d", beat_data[beats][0]);
      if (code != 1) break;
      for (int i = 1; i < 4 * P; i++) begin
        if ($fscanf(handle, "%d", beat_data[beats][i]) != 1) $fatal(1, "foe: short beat line");
      end
      beats++;
    end
    if (beats == MaxBeats && $fscanf(handle, "%d", code) == 1) $fatal(1, "foe: too many beats");
    $fclose(handle);
    handle = $fopen({data_dir, "/schedule.txt"}, "r");
    if (handle == 0) $fatal(1, "foe: cannot open schedule.txt");
    cycles = 0;
    while (cycles < MaxCycles) begin
      code = $fscanf(handle, "%d", schedule[cycles][0]);
      if (code != 1) break;
      for (int i = 1; i < Columns; i++) begin
        if ($fscanf(handle, "%d", schedule[cycles][i]) != 1) $fatal(1, "foe: short schedule line");
      end
      cycles++;
    end
    if (cycles == MaxCycles && $fscanf(handle, "%d", code) == 1) $fatal(1, "foe: schedule too long");
    $fclose(handle);
    $display("foe: %0d beats over %0d cycles, P = %0d", beats, cycles, P);

    // Dump the coarse thresholds for every size
    handle = $fopen({data_dir, "/thresholds.txt"}, "w");
    if (handle == 0) $fatal(1, "foe: cannot write thresholds.txt");
    for (int size = 16; size <= 128; size *= 2) begin
      for (int log2 = 0; log2 < 16; log2++) begin
        $fdisplay(handle, "%0d %0d %0d", size, log2, foe_coarse_threshold(size, log2));
      end
    end
    $fclose(handle);
  end

  // Model the slope source
  logic [15:0] slope_beat_q;
  longint true_freq;
  logic slope_on;
  logic signed [15:0] slope_pipe[SlopeDelay];
  logic [SlopeDelay-1:0] slope_valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_beat_q <= '0;
      slope_valid_pipe <= '0;
    end else begin
      automatic longint residual = (true_freq - longint'(foe_cdc_freq)) * P;
      automatic longint slope = (residual + 128) >>> 8;
      if (slope > 32767) slope = 32767;
      if (slope < -32768) slope = -32768;
      slope_beat_q <= {slope_beat_q[14:0], mimo_foe_valid && slope_on};
      slope_valid_pipe <= {slope_valid_pipe[SlopeDelay-2:0], slope_beat_q[15]};
      for (int i = SlopeDelay - 1; i > 0; i--) slope_pipe[i] <= slope_pipe[i-1];
      slope_pipe[0] <= 16'(slope);
    end
  end

  assign cpr_foe_valid = slope_valid_pipe[SlopeDelay-1];
  assign cpr_foe_slope = slope_pipe[SlopeDelay-1];

  // Logs for the model comparison
  int out_log;
  int in_log;
  int freq_log;
  int reset_log;
  int cycle;
  int epoch;
  freq_t last_freq;
  int checks;
  int failures;
  int sent_cycle[MaxBeats];
  int received;
  longint peak_freq;
  logic coarse_done_q;
  int coarse_rise_cycle;
  freq_t coarse_rise_freq;

  task automatic fail(string message);
    failures++;
    $error("foe: %s", message);
  endtask

  // Drive the schedule
  initial begin
    ctl_dp_reset = 1'b0;
    ctl_dp_commit = '0;
    ctl_foe_cfg = '0;
    ctl_foe_ctrl = '0;
    mimo_foe_valid = 1'b0;
    mimo_foe_symbol = '0;
    mimo_foe_tag = '0;
    true_freq = 0;
    slope_on = 1'b0;
    checks = 0;
    failures = 0;
    epoch = 0;
    peak_freq = 0;
    out_log = $fopen({data_dir, "/out.txt"}, "w");
    in_log = $fopen({data_dir, "/in.txt"}, "w");
    freq_log = $fopen({data_dir, "/freq.txt"}, "w");
    reset_log = $fopen({data_dir, "/resets.txt"}, "w");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      mimo_foe_valid = schedule[c][0] != 0;
      ctl_foe_ctrl.coarse_load = schedule[c][2] != 0;
      ctl_foe_ctrl.loop_reset = schedule[c][3] != 0;
      ctl_dp_reset = schedule[c][4] != 0;
      ctl_foe_ctrl.fine_enable = schedule[c][5] != 0;
      slope_on = schedule[c][6] != 0;
      ctl_dp_commit.request = schedule[c][7] != 0;
      ctl_dp_commit.immediate = 1'b1;
      ctl_foe_cfg.mode = mode_t'(schedule[c][8]);
      ctl_foe_cfg.kp_shift = 4'(schedule[c][9]);
      ctl_foe_cfg.ki_shift = 4'(schedule[c][10]);
      ctl_foe_cfg.coarse_beats_log2 = 4'(schedule[c][11]);
      true_freq = schedule[c][14];
      if (ctl_foe_ctrl.loop_reset || ctl_dp_reset) begin
        epoch++;
        $fdisplay(reset_log, "%0d %0d", cycle, ctl_dp_reset);
      end
      if (mimo_foe_valid) begin
        automatic int b = int'(schedule[c][1]);
        for (int pol = 0; pol < Pols; pol++) begin
          for (int n = 0; n < P; n++) begin
            mimo_foe_symbol[pol][n].re = 12'(beat_data[b][2*pol*P+n]);
            mimo_foe_symbol[pol][n].im = 12'(beat_data[b][2*pol*P+P+n]);
          end
        end
        mimo_foe_tag.out_beat = 16'(b);
        mimo_foe_tag.in_beat = 16'(b ^ 16'h5a5a);
        sent_cycle[b] = cycle;
        $fdisplay(in_log, "%0d %0d %0d %0d", b, cycle, epoch, ctl_dp_reset);
      end

      // Check the coarse estimate
      if (schedule[c][12] == 1) begin
        checks++;
        $display("foe: coarse check at cycle %0d, frequency %0d, expected %0d", cycle,
                 foe_cdc_freq, schedule[c][13]);
        if (!foe_ctl_status.coarse_done) fail("coarse_done not set");
        if (longint'(foe_cdc_freq) != schedule[c][13]) fail("coarse estimate differs from model");
        if (foe_ctl_status.nco_freq != foe_cdc_freq) fail("status frequency differs from port");

        // Check coarse done timing
        begin
          automatic int delay = coarse_rise_cycle - sent_cycle[int'(schedule[c][15])];
          $display("foe: coarse_done rose %0d cycles after the last window beat, expected %0d",
                   delay, CoarseLatency);
          if (delay != CoarseLatency) fail("coarse_done at the wrong cycle");
          if (longint'(coarse_rise_freq) != schedule[c][13])
            fail("frequency not loaded with coarse_done");
        end
      end

      // Check fine loop convergence
      if (schedule[c][12] == 2) begin
        automatic longint error = longint'(foe_cdc_freq) - schedule[c][13];
        checks++;
        $display("foe: fine loop at cycle %0d, frequency %0d, target %0d, peak %0d", cycle,
                 foe_cdc_freq, schedule[c][13], peak_freq);
        if (error > schedule[c][13] / 50 || error < -schedule[c][13] / 50)
          fail("fine loop did not converge within 2 %");
        if (peak_freq > schedule[c][13] + schedule[c][13] / 20)
          fail("fine loop overshoot above 5 %");
      end

      // Check that no estimate has been loaded yet
      if (schedule[c][12] == 4) begin
        checks++;
        $display("foe: quiet check at cycle %0d, coarse_done %0d", cycle,
                 foe_ctl_status.coarse_done);
        if (foe_ctl_status.coarse_done) fail("coarse estimate loaded from a dropped window");
      end

      // Check the state after a soft reset
      if (schedule[c][12] == 3) begin
        checks++;
        $display("foe: soft reset check at cycle %0d", cycle);
        if (foe_cdc_freq != '0 || foe_ctl_status.coarse_done)
          fail("state not cleared by soft reset");
      end
    end
    repeat (Latency + 4) @(posedge clk);
    $fclose(out_log);
    $fclose(in_log);
    $fclose(freq_log);
    $fclose(reset_log);
    $display("foe: %0d outputs, %0d checks, %0d failures", received, checks, failures);
    if (failures == 0 && checks > 0 && received > 0) $display("TEST PASSED");
    else $error("foe: test failed");
    $finish;
  end

  // Monitor outputs, latency and frequency
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      received <= 0;
      last_freq <= '0;
      coarse_done_q <= 1'b0;
      coarse_rise_cycle <= -1;
    end else begin
      cycle <= cycle + 1;
      coarse_done_q <= foe_ctl_status.coarse_done;
      if (foe_ctl_status.coarse_done && !coarse_done_q) begin
        coarse_rise_cycle <= cycle;
        coarse_rise_freq  <= foe_cdc_freq;
      end
      if (slope_on && longint'(foe_cdc_freq) > peak_freq) peak_freq <= longint'(foe_cdc_freq);
      if (cycle == 0 || foe_cdc_freq != last_freq)
        $fdisplay(freq_log, "%0d %0d", cycle, foe_cdc_freq);
      last_freq <= foe_cdc_freq;
      if (ctl_dp_reset && foe_cpr_valid) begin
        failures++;
        $error("foe: output valid during soft reset");
      end
      if (foe_cpr_valid) begin
        automatic int b = int'(foe_cpr_tag.out_beat);
        checks++;
        if (foe_cpr_tag.in_beat != (foe_cpr_tag.out_beat ^ 16'h5a5a)) begin
          failures++;
          $error("foe: tag corrupted on beat %0d", b);
        end
        if (cycle - sent_cycle[b] != Latency) begin
          failures++;
          $error("foe: beat %0d latency %0d", b, cycle - sent_cycle[b]);
        end
        $fwrite(out_log, "%0d %0d", b, cycle);
        for (int pol = 0; pol < Pols; pol++) begin
          for (int n = 0; n < P; n++) begin
            $fwrite(out_log, " %0d %0d", int'(foe_cpr_polar[pol][n].mag),
                    int'(foe_cpr_polar[pol][n].phase));
          end
        end
        $fwrite(out_log, "\n");
        received <= received + 1;
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (MaxCycles + 1000) @(posedge clk);
    $fatal(1, "foe: watchdog expired");
  end

endmodule
