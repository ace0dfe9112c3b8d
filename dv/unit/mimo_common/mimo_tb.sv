// Equalizer unit testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int S = 2 * P;
  localparam int SampleBits = Pols * S * 2 * SampleWidth;
  localparam int SymbolBits = Pols * P * 2 * EqWidth;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset;
  commit_t ctl_dp_commit;
  mimo_cfg_t ctl_mimo_cfg;
  mimo_ctrl_t ctl_mimo_ctrl;
  logic tr_mimo_valid;
  sample_t [Pols-1:0][S-1:0] tr_mimo_sample;
  beat_tag_t tr_mimo_tag;
  logic fsync_mimo_singularity;
  logic mimo_foe_valid;
  symbol_t [Pols-1:0][P-1:0] mimo_foe_symbol;
  beat_tag_t mimo_foe_tag;
  mimo_status_t mimo_ctl_status;
  llr_ring_t llr_mimo_ring = '{valid: 1'b1, offset: '0};

  chd_mimo #(
      .SymbolsPerBeat(P)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (ctl_dp_reset),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_mimo_cfg          (ctl_mimo_cfg),
      .ctl_mimo_ctrl         (ctl_mimo_ctrl),
      .llr_mimo_ring         (llr_mimo_ring),
      .tr_mimo_valid         (tr_mimo_valid),
      .tr_mimo_sample        (tr_mimo_sample),
      .tr_mimo_tag           (tr_mimo_tag),
      .fsync_mimo_singularity(fsync_mimo_singularity),
      .mimo_foe_valid        (mimo_foe_valid),
      .mimo_foe_symbol       (mimo_foe_symbol),
      .mimo_foe_tag          (mimo_foe_tag),
      .mimo_ctl_status       (mimo_ctl_status)
  );

  always #1 clk = ~clk;

  string data_dir;
  int stim_file;
  int expect_file;
  int status_file;
  int out_file;
  int cycles;
  int tolerance;
  int errors = 0;
  int checks = 0;
  int out_beats = 0;
  int expected_beats = 0;
  int cycle = 0;

  // Queue the status checks
  int status_cycle[$];
  int status_kind[$];
  int status_value[$];

  // Preset the tap accumulators
  localparam int AccBits = chd_mimo_pkg::Filters * chd_mimo_pkg::Taps * 2 * chd_mimo_pkg::AccWidth;

  int preset_file;
  int preset_cycle[$];
  logic [AccBits-1:0] preset_word[$];
  chd_mimo_pkg::acc_t [chd_mimo_pkg::Filters-1:0][chd_mimo_pkg::Taps-1:0] preset_acc;
  logic preset_on = 1'b0;

  // Stimulus of one cycle
  int valid;
  int dp_reset;
  int tap_reset;
  int update_enable;
  int rde_enable;
  int tap_filter;
  int tap_index;
  int counter_clear;
  int fsync;
  int mode;
  int mu_cma;
  int mu_rde;
  int window_log2;
  int threshold;
  int reseed;
  int in_beat;
  int out_beat;
  int commit;
  int commit_immediate;
  int commit_beat;
  int track;
  int mu_qam;
  int ring_valid;
  int ring_offset;
  int recentre;
  logic [SampleBits-1:0] samples;

  function automatic int read_stimulus();
    return $fscanf(
        stim_file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h\n",
        valid,
        dp_reset,
        tap_reset,
        update_enable,
        rde_enable,
        tap_filter,
        tap_index,
        counter_clear,
        fsync,
        mode,
        mu_cma,
        mu_rde,
        window_log2,
        threshold,
        reseed,
        in_beat,
        out_beat,
        commit,
        commit_immediate,
        commit_beat,
        track,
        mu_qam,
        ring_valid,
        ring_offset,
        recentre,
        samples
    );
  endfunction

  task automatic apply_configuration();
    ctl_mimo_cfg.mode = mode_t'(mode);
    ctl_mimo_cfg.mu_cma_shift = 4'(mu_cma);
    ctl_mimo_cfg.mu_rde_shift = 4'(mu_rde);
    ctl_mimo_cfg.mu_qam_shift = 4'(mu_qam);
    ctl_mimo_cfg.singularity_window_log2 = 5'(window_log2);
    ctl_mimo_cfg.singularity_threshold = 8'(threshold);
    ctl_mimo_cfg.reseed_enable = reseed[0];
    ctl_mimo_cfg.recentre_enable = recentre[0];
    llr_mimo_ring.valid = ring_valid[0];
    llr_mimo_ring.offset = 17'(ring_offset);
  endtask

  task automatic compare_beat();
    int tag;
    logic [SymbolBits-1:0] expected;
    symbol_t [Pols-1:0][P-1:0] expected_symbol;
    int code;
    $fdisplay(out_file, "%0d %h", int'(mimo_foe_tag.out_beat), mimo_foe_symbol);
    out_beats++;
    if (expect_file == 0 || $feof(expect_file)) return;
    code = $fscanf(expect_file, "%d %h\n", tag, expected);
    if (code != 2) return;
    expected_beats++;
    expected_symbol = expected;
    checks++;
    if (mimo_foe_tag.out_beat != beat_number_t'(tag)) begin
      $error("beat %0d: tag %0d, expected %0d", out_beats - 1, int'(mimo_foe_tag.out_beat), tag);
      errors++;
    end
    for (int pol = 0; pol < Pols; pol++) begin
      for (int symbol = 0; symbol < P; symbol++) begin
        int diff_re;
        int diff_im;
        diff_re = int'(mimo_foe_symbol[pol][symbol].re) - int'(expected_symbol[pol][symbol].re);
        diff_im = int'(mimo_foe_symbol[pol][symbol].im) - int'(expected_symbol[pol][symbol].im);
        if (diff_re > tolerance || diff_re < -tolerance || diff_im > tolerance || diff_im < -tolerance) begin
          if (errors < 20) begin
            $error("beat %0d pol %0d symbol %0d: got (%0d, %0d), expected (%0d, %0d)",
                   out_beats - 1, pol, symbol, int'(mimo_foe_symbol[pol][symbol].re),
                   int'(mimo_foe_symbol[pol][symbol].im), int'(expected_symbol[pol][symbol].re),
                   int'(expected_symbol[pol][symbol].im));
          end
          errors++;
        end
      end
    end
  endtask

  task automatic check_status();
    while (status_cycle.size() > 0 && status_cycle[0] == cycle) begin
      int kind;
      int value;
      logic [31:0] rings;
      logic [31:0] centring;
      kind  = status_kind.pop_front();
      value = status_value.pop_front();
      void'(status_cycle.pop_front());
      checks++;
      case (kind)
        0: begin
          if (mimo_ctl_status.tap != tap_t'(value)) begin
            $error("cycle %0d: tap readback %h, expected %h", cycle, int'(mimo_ctl_status.tap),
                   value[23:0]);
            errors++;
          end
        end
        1: begin
          if (mimo_ctl_status.error_power[0] != 16'(value)) begin
            $error("cycle %0d: error power of X %0d, expected %0d", cycle,
                   int'(mimo_ctl_status.error_power[0]), value);
            errors++;
          end
        end
        2: begin
          if (mimo_ctl_status.singularity_count != counter_t'(value)) begin
            $error("cycle %0d: singularity count %0d, expected %0d", cycle,
                   int'(mimo_ctl_status.singularity_count), value);
            errors++;
          end
        end
        3: begin
          if (mimo_ctl_status.singularity_count < counter_t'(value)) begin
            $error("cycle %0d: singularity count %0d, expected at least %0d", cycle,
                   int'(mimo_ctl_status.singularity_count), value);
            errors++;
          end
        end
        4: begin
          if (mimo_foe_valid !== 1'b0) begin
            $error("cycle %0d: output valid during soft reset", cycle);
            errors++;
          end
        end
        5: begin
          if (mimo_ctl_status.error_power[1] != 16'(value)) begin
            $error("cycle %0d: error power of Y %0d, expected %0d", cycle,
                   mimo_ctl_status.error_power[1], value);
            errors++;
          end
        end
        6: begin
          rings = 32'({
            mimo_ctl_status.ring_offset,
            mimo_ctl_status.ring_valid,
            mimo_ctl_status.rde[1],
            mimo_ctl_status.rde[0]
          });
          if (rings != 32'(value)) begin
            $error("cycle %0d: ring offset %0d, valid %0d, RDE %0d%0d, expected %0d, %0d, %0d%0d",
                   cycle, rings >> 3, rings[2], rings[1], rings[0], value >> 3, value[2], value[1],
                   value[0]);
            errors++;
          end
        end
        7: begin
          centring = 32'({
            mimo_ctl_status.recentre_count,
            mimo_ctl_status.recentre_shift[1],
            mimo_ctl_status.recentre_shift[0]
          });
          if (centring != 32'(value)) begin
            $error("cycle %0d: re-centre count %0d, shifts %0d %0d, expected %0d, %0d %0d", cycle,
                   centring >> 8, $signed(centring[3:0]), $signed(centring[7:4]), value >> 8,
                   $signed(value[3:0]), $signed(value[7:4]));
            errors++;
          end
        end
        default: begin
          $error("unknown status check kind %0d", kind);
          errors++;
        end
      endcase
    end
  endtask

  initial begin
    int code;

    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "missing +data_dir");
    if (!$value$plusargs("tolerance=%d", tolerance)) tolerance = 0;
    stim_file = $fopen({data_dir, "/stim.txt"}, "r");
    if (stim_file == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);
    expect_file = $fopen({data_dir, "/expect_out.txt"}, "r");
    if (expect_file == 0) $fatal(1, "cannot open %s/expect_out.txt", data_dir);
    status_file = $fopen({data_dir, "/expect_status.txt"}, "r");
    if (status_file == 0) $fatal(1, "cannot open %s/expect_status.txt", data_dir);
    out_file = $fopen({data_dir, "/out.txt"}, "w");
    if (status_file != 0) begin
      int c;
      int k;
      int v;
      while ($fscanf(
          status_file, "%d %d %h\n", c, k, v
      ) == 3) begin
        status_cycle.push_back(c);
        status_kind.push_back(k);
        status_value.push_back(v);
      end
    end
    // Read the presets, if the test has any
    preset_file = $fopen({data_dir, "/preset.txt"}, "r");
    if (preset_file != 0) begin
      int c;
      logic [AccBits-1:0] w;
      while ($fscanf(preset_file, "%d %h\n", c, w) == 2) begin
        preset_cycle.push_back(c);
        preset_word.push_back(w);
      end
      $fclose(preset_file);
      $display("mimo tb: %0d tap presets", preset_cycle.size());
    end

    code = $fscanf(stim_file, "%d\n", cycles);
    $display("mimo tb: P=%0d, %0d cycles, %0d status checks, tolerance %0d", P, cycles,
             status_cycle.size(), tolerance);

    ctl_dp_reset = 1'b0;
    ctl_dp_commit = '0;
    ctl_mimo_cfg = '0;
    ctl_mimo_ctrl = '0;
    tr_mimo_valid = 1'b0;
    tr_mimo_sample = '0;
    tr_mimo_tag = '0;
    fsync_mimo_singularity = 1'b0;

    // Read the first line early, so the configuration is in place at reset release.
    code = read_stimulus();
    apply_configuration();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle > 0) begin
        code = read_stimulus();
        if (code != 26) $fatal(1, "stim line %0d unparsed (%0d fields)", cycle, code);
      end
      tr_mimo_valid = valid[0];
      tr_mimo_sample = samples;
      tr_mimo_tag.in_beat = beat_number_t'(in_beat);
      tr_mimo_tag.out_beat = beat_number_t'(out_beat);
      ctl_dp_reset = dp_reset[0];
      ctl_dp_commit.request = commit[0];
      ctl_dp_commit.immediate = commit_immediate[0];
      ctl_dp_commit.out_beat = beat_number_t'(commit_beat);
      ctl_mimo_ctrl.tap_reset = tap_reset[0];
      ctl_mimo_ctrl.update_enable = update_enable[0];
      ctl_mimo_ctrl.rde_enable = rde_enable[0];
      ctl_mimo_ctrl.track = track[0];
      ctl_mimo_ctrl.tap_filter = 2'(tap_filter);
      ctl_mimo_ctrl.tap_index = 4'(tap_index);
      ctl_mimo_ctrl.counter_clear = counter_clear[0];
      fsync_mimo_singularity = fsync[0];
      apply_configuration();
      if (preset_cycle.size() > 0 && preset_cycle[0] == cycle) begin
        void'(preset_cycle.pop_front());
        preset_acc = preset_word.pop_front();
        preset_on  = 1'b1;
      end

      // Sample at the following negedge, where this cycle's outputs are stable.
      @(posedge clk);
      @(negedge clk);
      preset_on = 1'b0;
      if (mimo_foe_valid) compare_beat();
      check_status();
      if (cycle % 500 == 0) begin
        $display(
            "cycle %0d: %0d output beats, %0d checks, %0d errors, error power %0d %0d, count %0d, re-centres %0d",
            cycle, out_beats, checks, errors, int'(mimo_ctl_status.error_power[0]),
            int'(mimo_ctl_status.error_power[1]), int'(mimo_ctl_status.singularity_count),
            int'(mimo_ctl_status.recentre_count));
      end
    end

    if (preset_cycle.size() != 0) begin
      $error("%0d tap presets never applied", preset_cycle.size());
      errors++;
    end
    if (status_cycle.size() != 0) begin
      $error("%0d status checks never ran", status_cycle.size());
      errors++;
    end
    if (expect_file != 0 && !$feof(expect_file)) begin
      int tag;
      logic [SymbolBits-1:0] expected;
      if ($fscanf(expect_file, "%d %h\n", tag, expected) == 2) begin
        $error("expected output beats were not produced (%0d compared)", expected_beats);
        errors++;
      end
    end
    $fclose(out_file);
    $display("mimo tb: %0d output beats, %0d compared, %0d checks, %0d errors", out_beats,
             expected_beats, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WatchdogCycles);
  end

endmodule
