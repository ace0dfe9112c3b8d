// Timing recovery chain testbench

module tb #(
    parameter int SymbolsPerBeat = 16
);
  import chd_pkg::*;

  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int BandBins = 3 * SymbolsPerBeat / 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  commit_t ctl_dp_commit = '0;
  fe_cfg_t ctl_fe_cfg;
  fe_ctrl_t ctl_fe_ctrl = '0;
  cdc_cfg_t ctl_cdc_cfg;
  cdc_ctrl_t ctl_cdc_ctrl;
  tr_cfg_t ctl_tr_cfg;
  tr_ctrl_t ctl_tr_ctrl = '0;

  logic adc_fe_valid = 1'b0;
  adc_sample_t [Lanes-1:0][Samples-1:0] adc_fe_sample = '0;
  logic fe_cdc_valid;
  sample_t [Pols-1:0][Samples-1:0] fe_cdc_sample;
  beat_tag_t fe_cdc_tag;
  fe_status_t fe_ctl_status;

  logic cdc_tr_valid;
  sample_t [Pols-1:0][Samples:0] cdc_tr_sample;
  slip_t cdc_tr_window;
  beat_tag_t cdc_tr_tag;
  logic cdc_tr_edge_valid;
  spectrum_t [Pols-1:0][BandBins-1:0] cdc_tr_edge_low;
  spectrum_t [Pols-1:0][BandBins-1:0] cdc_tr_edge_high;
  cdc_status_t cdc_ctl_status;

  logic tr_cdc_valid;
  tau_t tr_cdc_tau;
  slip_t tr_cdc_slip;
  logic tr_mimo_valid;
  sample_t [Pols-1:0][Samples-1:0] tr_mimo_sample;
  beat_tag_t tr_mimo_tag;
  tr_status_t tr_ctl_status;

  chd_fe #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_fe (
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

  chd_cdc #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_cdc (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_reset     (ctl_dp_reset),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_cdc_cfg      (ctl_cdc_cfg),
      .ctl_cdc_ctrl     (ctl_cdc_ctrl),
      .fe_cdc_valid     (fe_cdc_valid),
      .fe_cdc_sample    (fe_cdc_sample),
      .fe_cdc_tag       (fe_cdc_tag),
      .tr_cdc_valid     (tr_cdc_valid),
      .tr_cdc_tau       (tr_cdc_tau),
      .tr_cdc_slip      (tr_cdc_slip),
      .foe_cdc_freq     (foe_cdc_freq),
      .cdc_tr_valid     (cdc_tr_valid),
      .cdc_tr_sample    (cdc_tr_sample),
      .cdc_tr_window    (cdc_tr_window),
      .cdc_tr_tag       (cdc_tr_tag),
      .cdc_tr_edge_valid(cdc_tr_edge_valid),
      .cdc_tr_edge_low  (cdc_tr_edge_low),
      .cdc_tr_edge_high (cdc_tr_edge_high),
      .cdc_ctl_status   (cdc_ctl_status)
  );

  chd_tr #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_tr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_reset     (ctl_dp_reset),
      .ctl_dp_commit    (ctl_dp_commit),
      .ctl_tr_cfg       (ctl_tr_cfg),
      .ctl_tr_ctrl      (ctl_tr_ctrl),
      .cdc_tr_valid     (cdc_tr_valid),
      .cdc_tr_sample    (cdc_tr_sample),
      .cdc_tr_window    (cdc_tr_window),
      .cdc_tr_tag       (cdc_tr_tag),
      .cdc_tr_edge_valid(cdc_tr_edge_valid),
      .cdc_tr_edge_low  (cdc_tr_edge_low),
      .cdc_tr_edge_high (cdc_tr_edge_high),
      .tr_cdc_valid     (tr_cdc_valid),
      .tr_cdc_tau       (tr_cdc_tau),
      .tr_cdc_slip      (tr_cdc_slip),
      .tr_mimo_valid    (tr_mimo_valid),
      .tr_mimo_sample   (tr_mimo_sample),
      .tr_mimo_tag      (tr_mimo_tag),
      .tr_ctl_status    (tr_ctl_status)
  );

  always #5 clk = ~clk;

  string data_dir;
  int settings_file;
  int adc_file;
  int edge_file;
  int beat_file;
  int block_file;
  int cycle = 0;
  int edges = 0;
  int hold_edges;
  int duty_percent;
  int watchdog_cycles;
  int duty_credit = 0;
  bit adc_done = 0;
  int beats_played = 0;
  int kp_shift;
  int ki_shift;
  int metric_shift;
  int cd_ps_nm;
  int fe_gain;
  int preload_edge = -1;
  int preload_enable;
  int centre_enable;
  int foe_freq;
  int foe_freq_edge;
  int centre_search_edge;
  int centre_file;
  int centre_last = 0;
  logic done_last = 1'b0;
  freq_t foe_cdc_freq = '0;

  logic [8*Samples-1:0] lane_word[Lanes];

  always @(posedge clk) cycle <= cycle + 1;

  // Read one setting by name
  function automatic int setting(input string name);
    string key;
    int value;
    int code;
    void'($rewind(settings_file));
    while (!$feof(
        settings_file
    )) begin
      code = $fscanf(settings_file, "%s %d\n", key, value);
      if (code == 2 && key == name) return value;
    end
    $fatal(1, "tb: setting %s missing", name);
    return 0;
  endfunction

  // Read one ADC beat
  function automatic bit read_beat();
    for (int lane = 0; lane < Lanes; lane++) begin
      if ($fscanf(adc_file, "%h\n", lane_word[lane]) != 1) return 0;
    end
    return 1;
  endfunction

  // Pace the ADC beats
  always @(posedge clk) begin
    if (rst_n && !adc_done) begin
      duty_credit += duty_percent;
      if (duty_credit >= 100) begin
        duty_credit -= 100;
        if (read_beat()) begin
          adc_fe_valid <= 1'b1;
          for (int lane = 0; lane < Lanes; lane++) begin
            adc_fe_sample[lane] <= lane_word[lane];
          end
          beats_played++;
        end else begin
          adc_done = 1;
          adc_fe_valid <= 1'b0;
        end
      end else begin
        adc_fe_valid <= 1'b0;
        for (int lane = 0; lane < Lanes; lane++) begin
          adc_fe_sample[lane] <= Samples'($urandom);
        end
      end
    end else begin
      adc_fe_valid <= 1'b0;
    end
  end

  // Sequence the loop controls
  always @(posedge clk) begin
    ctl_tr_ctrl.rate_preload <= 1'b0;
    if (cdc_tr_edge_valid) begin
      edges++;
      $fdisplay(edge_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, edges,
                int'(ctl_tr_ctrl.loop_enable), int'(tr_ctl_status.tau), int'(tr_ctl_status.rate),
                int'(tr_ctl_status.locked), int'(tr_ctl_status.slip_count),
                int'(tr_ctl_status.overflow_count), int'(tr_ctl_status.metric),
                int'(tr_ctl_status.metric_valid), $signed(u_tr.u_loop.lock_average_q));
      if (edges == hold_edges && preload_enable) begin
        ctl_tr_ctrl.rate_preload <= 1'b1;
        preload_edge = edges;
        $display("tb: preload after %0d band edges at cycle %0d", edges, cycle);
      end
      if (edges == hold_edges + 1) begin
        ctl_tr_ctrl.loop_enable <= 1'b1;
      end
      if (edges == foe_freq_edge) begin
        foe_cdc_freq <= freq_t'(foe_freq);
        $display("tb: frequency %0d to the compensator after %0d band edges", foe_freq, edges);
      end

      // Hand the centre over once the frequency has passed the handover registers.
      if (foe_freq_edge > 0 && edges == foe_freq_edge + 4) begin
        ctl_cdc_ctrl.centre_track <= 1'b1;
      end

      // Search the centre
      if (edges == centre_search_edge) begin
        ctl_cdc_ctrl.centre_search <= 1'b1;
        $display("tb: centre search from band edge %0d", edges);
      end else if (ctl_cdc_ctrl.centre_search && cdc_ctl_status.centre_done && edges > centre_search_edge + 2)
      begin
        ctl_cdc_ctrl.centre_search <= 1'b0;
        $display("tb: centre search stopped at bin %0d after %0d band edges",
                 $signed(cdc_ctl_status.centre), edges);
      end
    end
  end

  // Log centre moves and stop
  always @(posedge clk) begin
    int centre_now;
    centre_now = int'($signed(cdc_ctl_status.centre));
    if (rst_n && (centre_now != centre_last || cdc_ctl_status.centre_done != done_last)) begin
      centre_last = centre_now;
      done_last   = cdc_ctl_status.centre_done;
      $fdisplay(centre_file, "%0d %0d %0d %0d %0d", cycle, edges, centre_last,
                cdc_ctl_status.centre_done, ctl_cdc_ctrl.centre_search);
      $display("tb: centre at bin %0d after %0d band edges%s", centre_last, edges,
               cdc_ctl_status.centre_done ? ", search stopped" : "");
    end
  end

  // Dump band-edge bins on request
  int bin_file = 0;

  always @(posedge clk) begin
    if (bin_file != 0 && cdc_tr_edge_valid) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int bin = 0; bin < BandBins; bin++) begin
          $fwrite(bin_file, "%0d %0d %0d %0d ", int'(cdc_tr_edge_low[pol][bin].re),
                  int'(cdc_tr_edge_low[pol][bin].im), int'(cdc_tr_edge_high[pol][bin].re),
                  int'(cdc_tr_edge_high[pol][bin].im));
        end
      end
      $fwrite(bin_file, "\n");
    end
  end

  // Log blocks and output beats
  always @(posedge clk) begin
    if (cdc_tr_valid) begin
      $fdisplay(block_file, "%0d %0d %0d", cycle, cdc_tr_window, int'(cdc_tr_tag.in_beat));
    end
    if (tr_mimo_valid) begin
      $fwrite(beat_file, "%0d %0d %0d", cycle, int'(tr_mimo_tag.in_beat),
              int'(tr_mimo_tag.out_beat));
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n < Samples; n++) begin
          $fwrite(beat_file, " %0d %0d", int'(tr_mimo_sample[pol][n].re),
                  int'(tr_mimo_sample[pol][n].im));
        end
      end
      $fwrite(beat_file, "\n");
    end
  end

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "tb: +data_dir missing");
    settings_file = $fopen({data_dir, "/settings.txt"}, "r");
    if (settings_file == 0) $fatal(1, "tb: cannot open settings.txt");
    adc_file = $fopen({data_dir, "/adc.hex"}, "r");
    if (adc_file == 0) $fatal(1, "tb: cannot open adc.hex");
    edge_file   = $fopen({data_dir, "/edges.txt"}, "w");
    beat_file   = $fopen({data_dir, "/beats.txt"}, "w");
    block_file  = $fopen({data_dir, "/blocks.txt"}, "w");
    centre_file = $fopen({data_dir, "/centre.txt"}, "w");
    if ($test$plusargs("dump_bins")) bin_file = $fopen({data_dir, "/bins.txt"}, "w");

    // Read the run settings
    hold_edges = setting("hold_edges");
    duty_percent = setting("duty_percent");
    watchdog_cycles = setting("watchdog_cycles");
    kp_shift = setting("kp_shift");
    ki_shift = setting("ki_shift");
    metric_shift = setting("metric_shift");
    cd_ps_nm = setting("cd_ps_nm");
    fe_gain = setting("fe_gain");
    preload_enable = setting("preload");
    centre_enable = setting("centre_enable");
    foe_freq = setting("foe_freq");
    foe_freq_edge = setting("foe_freq_edge");
    centre_search_edge = setting("centre_search_edge");
    $display("tb: P %0d, hold %0d band edges, duty %0d %%, cd %0d ps/nm", SymbolsPerBeat,
             hold_edges, duty_percent, cd_ps_nm);

    // Set the registers
    ctl_fe_cfg = '0;
    ctl_fe_cfg.dc_enable = 1'b1;
    ctl_fe_cfg.dc_leak_shift = 4'd10;
    ctl_fe_cfg.gsop_enable = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      ctl_fe_cfg.gain[lane] = 10'(fe_gain);
      ctl_fe_cfg.skew_tap[lane][3] = 10'sd256;
    end
    ctl_cdc_cfg.sample_rate_mhz = 18'd128000;
    ctl_cdc_cfg.wavelength_pm = 16'd50000;
    ctl_cdc_cfg.centre_enable = centre_enable[0];
    ctl_cdc_cfg.centre_blocks_log2 = 3'(setting("centre_blocks_log2"));
    ctl_cdc_ctrl.cd_ps_nm = cd_t'(cd_ps_nm);
    ctl_cdc_ctrl.centre_search = 1'b0;
    ctl_cdc_ctrl.centre_track = 1'b0;
    ctl_tr_cfg.kp_shift = 4'(kp_shift);
    ctl_tr_cfg.ki_shift = 4'(ki_shift);
    ctl_tr_cfg.metric_shift = 4'(metric_shift);

    // Reset, then commit at once
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ctl_dp_commit.request   <= 1'b1;
    ctl_dp_commit.immediate <= 1'b1;
    @(posedge clk);
    ctl_dp_commit <= '0;
  end

  // Finish or time out
  initial begin
    wait (rst_n);
    while (!adc_done && cycle < watchdog_cycles) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("tb: cycle %0d, %0d beats played, %0d band edges, rate %0d, locked %0d", cycle,
                 beats_played, edges, int'(tr_ctl_status.rate), int'(tr_ctl_status.locked));
      end
    end
    if (!adc_done) begin
      $fatal(1, "tb: watchdog after %0d cycles", cycle);
    end
    repeat (200) @(posedge clk);
    $fclose(edge_file);
    $fclose(beat_file);
    $fclose(block_file);
    $fclose(centre_file);
    $display("tb: simulation done, %0d beats played, %0d band edges, preload at %0d", beats_played,
             edges, preload_edge);
    $finish;
  end

endmodule
