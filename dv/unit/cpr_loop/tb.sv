// Closed fine frequency loop testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int MaxBeats = 4096;
  localparam int LoopBudget = 64;
  localparam int ExpectedDelay = 43 + $clog2(P / 8);
  localparam int FreqUpdate = 3;
  localparam int NcoOffset = 16;
  localparam int SettleBeats = 1500;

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
  freq_t foe_cdc_freq;
  foe_status_t foe_ctl_status;

  `include "../cpr_common/cpr_dut.svh"

  chd_foe #(
      .SymbolsPerBeat(P)
  ) u_foe (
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

  int beat_data[MaxBeats][4*P];
  int beats;
  int target;
  int qam;
  string data_dir;
  bit loaded = 1'b0;

  // Load the stimulus
  initial begin
    int handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "cpr_loop: no +data_dir");
    handle = $fopen({data_dir, "/config.txt"}, "r");
    if (handle == 0 || $fscanf(handle, "%d %d %d", beats, target, qam) != 3)
      $fatal(1, "cpr_loop: cannot read config.txt");
    $fclose(handle);
    if (beats > MaxBeats) $fatal(1, "cpr_loop: too many beats");
    handle = $fopen({data_dir, "/beats.txt"}, "r");
    if (handle == 0) $fatal(1, "cpr_loop: cannot open beats.txt");
    for (int b = 0; b < beats; b++) begin
      for (int i = 0; i < 4 * P; i++)
      if ($fscanf(handle, "%d", beat_data[b][i]) != 1) $fatal(1, "cpr_loop: short beats.txt");
    end
    $fclose(handle);
    $display("cpr_loop: %0s, %0d beats, target frequency %0d, P = %0d", qam ? "16QAM" : "QPSK",
             beats, target, P);
    loaded = 1'b1;
  end

  int cycle;
  int sent_cycle[MaxBeats];
  int strobes;
  int delay_checks;
  int failures;
  int outputs;
  int out_log;
  longint peak;
  longint settled_sum;
  int settled_count;

  // Drive beats, fine loop closed
  initial begin
    longint mean;
    ctl_dp_reset = 1'b0;
    ctl_dp_commit = '0;
    ctl_foe_cfg = '0;
    ctl_foe_ctrl = '0;
    ctl_cpr_cfg = '0;
    ctl_cpr_ctrl = '0;
    mimo_foe_valid = 1'b0;
    mimo_foe_symbol = '0;
    mimo_foe_tag = '0;
    wait (loaded);
    ctl_foe_cfg.mode = qam ? Mode16qam : ModeQpsk;
    ctl_foe_cfg.kp_shift = 4'd4;
    ctl_foe_cfg.ki_shift = 4'd7;
    ctl_foe_cfg.coarse_beats_log2 = 4'd5;
    ctl_cpr_cfg.mode = qam ? Mode16qam : ModeQpsk;
    out_log = $fopen({data_dir, "/out.txt"}, "w");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      ctl_foe_ctrl.fine_enable = 1'b1;
      mimo_foe_valid = 1'b1;
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n < P; n++) begin
          mimo_foe_symbol[pol][n].re = 12'(beat_data[b][2*pol*P+n]);
          mimo_foe_symbol[pol][n].im = 12'(beat_data[b][2*pol*P+P+n]);
        end
      end
      mimo_foe_tag.out_beat = 16'(b);
      mimo_foe_tag.in_beat = 16'(b);
      sent_cycle[b] = cycle;
      if (b % 500 == 0) $display("cpr_loop: beat %0d, frequency %0d", b, foe_cdc_freq);
    end
    @(negedge clk);
    mimo_foe_valid = 1'b0;
    repeat (100) @(posedge clk);
    $fclose(out_log);

    // Convergence and delay summary
    mean = settled_count > 0 ? settled_sum / settled_count : 0;
    $display("cpr_loop: mean frequency %0d over the last %0d slopes, target %0d, peak %0d", mean,
             settled_count, target, peak);
    $display("cpr_loop: %0d slopes, %0d delay checks, %0d outputs, budget %0d beats", strobes,
             delay_checks, outputs, LoopBudget);
    if (settled_count == 0 || mean - target > target / 50 || target - mean > target / 50) begin
      failures++;
      $error("cpr_loop: mean frequency not within 2 %% of the offset");
    end
    if (failures == 0 && delay_checks > 0 && outputs > 0) $display("TEST PASSED");
    else $error("cpr_loop: %0d failures", failures);
    $finish;
  end

  // Measure the slope delays
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      strobes <= 0;
      delay_checks <= 0;
      failures <= 0;
      outputs <= 0;
      peak <= 0;
      settled_sum <= 0;
      settled_count <= 0;
    end else begin
      cycle <= cycle + 1;
      if (strobes > SettleBeats && cpr_foe_valid) begin
        settled_sum   <= settled_sum + longint'(foe_cdc_freq);
        settled_count <= settled_count + 1;
        if (longint'(foe_cdc_freq) > peak) peak <= longint'(foe_cdc_freq);
      end
      if (cpr_foe_valid) begin
        // Slope k belongs to beat k, and its update reaches the beat presented here.
        automatic int first_using = cycle + FreqUpdate - NcoOffset;
        automatic int delay = first_using - sent_cycle[strobes];
        if (delay != ExpectedDelay || delay > LoopBudget) begin
          failures <= failures + 1;
          $error("cpr_loop: slope %0d loop delay %0d beats, expected %0d", strobes, delay,
                 ExpectedDelay);
        end
        delay_checks <= delay_checks + 1;
        strobes <= strobes + 1;
      end
      if (cpr_fsync_valid) begin
        log_symbols(out_log, cycle);
        outputs <= outputs + 1;
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (MaxBeats + 2000) @(posedge clk);
    $fatal(1, "cpr_loop: watchdog expired");
  end

endmodule
