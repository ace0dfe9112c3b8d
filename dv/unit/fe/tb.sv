// Front-end testbench

module tb #(
    parameter int SymbolsPerBeat = 16
);
  import chd_pkg::*;

  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset;
  commit_t ctl_dp_commit;
  fe_cfg_t ctl_fe_cfg;
  fe_ctrl_t ctl_fe_ctrl;
  logic adc_fe_valid;
  adc_sample_t [Lanes-1:0][Samples-1:0] adc_fe_sample;
  logic fe_cdc_valid;
  sample_t [Pols-1:0][Samples-1:0] fe_cdc_sample;
  beat_tag_t fe_cdc_tag;
  fe_status_t fe_ctl_status;

  chd_fe #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .ctl_fe_cfg   (ctl_fe_cfg),
      .ctl_fe_ctrl  (ctl_fe_ctrl),
      .adc_fe_valid (adc_fe_valid),
      .adc_fe_sample(adc_fe_sample),
      .fe_cdc_valid (fe_cdc_valid),
      .fe_cdc_sample(fe_cdc_sample),
      .fe_cdc_tag   (fe_cdc_tag),
      .fe_ctl_status(fe_ctl_status)
  );

  always #5 clk = ~clk;

  string data_dir;
  int stim_file;
  int cfg_file;
  int out_file;
  int power_file;
  int clip_file;
  int checks = 0;
  int failures = 0;
  int cycle = 0;

  // Read expected events ahead
  int next_out_cycle;
  int next_out_tag;
  int next_power_cycle;
  int next_power;
  int next_clip_cycle;
  int next_clip[Lanes];

  int commit_tag;

  task automatic read_config();
    int value;
    int fields;
    if ($fscanf(cfg_file, "%d", commit_tag) != 1) begin
      $fatal(1, "cfg.txt: no commit tag");
    end
    fields = $fscanf(cfg_file, "%d", value);
    ctl_fe_cfg.dc_enable = value[0];
    fields += $fscanf(cfg_file, "%d", value);
    ctl_fe_cfg.dc_leak_shift = value[3:0];
    for (int lane = 0; lane < Lanes; lane++) begin
      fields += $fscanf(cfg_file, "%d", value);
      ctl_fe_cfg.gain[lane] = value[9:0];
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int tap = 0; tap < SkewTaps; tap++) begin
        fields += $fscanf(cfg_file, "%d", value);
        ctl_fe_cfg.skew_tap[lane][tap] = value[9:0];
      end
    end
    fields += $fscanf(cfg_file, "%d", value);
    ctl_fe_cfg.gsop_enable = value[0];
    if (fields != 3 + Lanes + Lanes * SkewTaps) begin
      $fatal(1, "cfg.txt: short configuration record");
    end
  endtask

  task automatic read_next_out();
    if ($fscanf(out_file, "%d %d", next_out_cycle, next_out_tag) != 2) begin
      next_out_cycle = -1;
    end
  endtask

  task automatic read_next_power();
    if ($fscanf(power_file, "%d %d", next_power_cycle, next_power) != 2) begin
      next_power_cycle = -1;
    end
  endtask

  task automatic read_next_clip();
    if ($fscanf(
            clip_file,
            "%d %d %d %d %d",
            next_clip_cycle,
            next_clip[0],
            next_clip[1],
            next_clip[2],
            next_clip[3]
        ) != 5) begin
      next_clip_cycle = -1;
    end
  endtask

  // Compare this cycle's outputs
  task automatic check_outputs();
    int expected;
    if (next_out_cycle == cycle) begin
      checks++;
      if (!fe_cdc_valid) begin
        $error("cycle %0d: output beat missing", cycle);
        failures++;
      end
      if (fe_cdc_tag.in_beat != beat_number_t'(next_out_tag) || fe_cdc_tag.out_beat != '0) begin
        $error("cycle %0d: tag %0d, expected %0d", cycle, int'(fe_cdc_tag.in_beat), next_out_tag);
        failures++;
      end
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n < Samples; n++) begin
          void'($fscanf(out_file, "%d", expected));
          if (fe_cdc_sample[pol][n].re != SampleWidth'(expected)) begin
            $error("cycle %0d: pol %0d sample %0d I %0d, expected %0d", cycle, pol, n,
                   int'(fe_cdc_sample[pol][n].re), expected);
            failures++;
          end
          void'($fscanf(out_file, "%d", expected));
          if (fe_cdc_sample[pol][n].im != SampleWidth'(expected)) begin
            $error("cycle %0d: pol %0d sample %0d Q %0d, expected %0d", cycle, pol, n,
                   int'(fe_cdc_sample[pol][n].im), expected);
            failures++;
          end
        end
      end
      read_next_out();
    end else if (fe_cdc_valid) begin
      $error("cycle %0d: unexpected output beat", cycle);
      failures++;
    end

    if (next_power_cycle == cycle) begin
      checks++;
      if (!fe_ctl_status.power_valid || fe_ctl_status.power != 24'(next_power)) begin
        $error("cycle %0d: power %0d valid %0b, expected %0d", cycle, int'(fe_ctl_status.power),
               int'(fe_ctl_status.power_valid), next_power);
        failures++;
      end
      read_next_power();
    end else if (fe_ctl_status.power_valid) begin
      $error("cycle %0d: unexpected power_valid", cycle);
      failures++;
    end

    if (next_clip_cycle == cycle) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        checks++;
        if (fe_ctl_status.clip_count[lane] != CounterWidth'(next_clip[lane])) begin
          $error("cycle %0d: lane %0d clip count %0d, expected %0d", cycle, lane,
                 int'(fe_ctl_status.clip_count[lane]), next_clip[lane]);
          failures++;
        end
      end
      read_next_clip();
    end
  endtask

  initial begin
    int cycles;
    int value;
    int valid;
    int reset;
    int clear;
    int commit;

    if (!$value$plusargs("data_dir=%s", data_dir)) begin
      $fatal(1, "no +data_dir");
    end
    stim_file  = $fopen({data_dir, "/stim.txt"}, "r");
    cfg_file   = $fopen({data_dir, "/cfg.txt"}, "r");
    out_file   = $fopen({data_dir, "/expect_out.txt"}, "r");
    power_file = $fopen({data_dir, "/expect_power.txt"}, "r");
    clip_file  = $fopen({data_dir, "/expect_clip.txt"}, "r");
    if (stim_file == 0 || cfg_file == 0 || out_file == 0 || power_file == 0 || clip_file == 0) begin
      $fatal(1, "cannot open the files in %s", data_dir);
    end
    if ($fscanf(stim_file, "%d", cycles) != 1) begin
      $fatal(1, "stim.txt: no cycle count");
    end

    read_config();
    read_next_out();
    read_next_power();
    read_next_clip();
    ctl_dp_reset  = 1'b0;
    ctl_dp_commit = '0;
    ctl_fe_ctrl   = '0;
    adc_fe_valid  = 1'b0;
    adc_fe_sample = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("fe: %0d cycles at P = %0d from %s", cycles, SymbolsPerBeat, data_dir);

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if ($fscanf(stim_file, "%d %d %d %d", valid, reset, clear, commit) != 4) begin
        $fatal(1, "stim.txt: cycle %0d unreadable", cycle);
      end
      adc_fe_valid = valid[0];
      ctl_dp_reset = reset[0];
      ctl_fe_ctrl.counter_clear = clear[0];
      ctl_dp_commit = '0;
      if (commit != 0) begin
        read_config();
        ctl_dp_commit.request   = 1'b1;
        ctl_dp_commit.immediate = commit == 1;
        ctl_dp_commit.in_beat   = beat_number_t'(commit_tag);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int n = 0; n < Samples; n++) begin
          if ($fscanf(stim_file, "%d", value) != 1) begin
            $fatal(1, "stim.txt: cycle %0d samples unreadable", cycle);
          end
          adc_fe_sample[lane][n] = AdcWidth'(value);
        end
      end
      #1;
      check_outputs();
      if (cycle % 500 == 0) begin
        $display("fe: cycle %0d, %0d checks, %0d failures", cycle, checks, failures);
      end
    end

    if (next_out_cycle != -1 || next_power_cycle != -1 || next_clip_cycle != -1) begin
      $error("expected events left unchecked (output %0d, power %0d, clip %0d)", next_out_cycle,
             next_power_cycle, next_clip_cycle);
      failures++;
    end
    $display("fe: %0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", Watchdog);
  end

endmodule
