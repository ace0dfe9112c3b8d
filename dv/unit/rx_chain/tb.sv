// Equalizer to LLR chain testbench

module tb #(
    parameter int SymbolsPerBeat = 16
);
  import chd_pkg::*;

  localparam int P = SymbolsPerBeat;
  localparam int Samples = 2 * P;
  localparam int SettleBeats = 32;
  localparam int CmaThreshold = 4096;
  localparam int CmaThreshold16qam = 5200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  commit_t ctl_dp_commit = '0;

  mimo_cfg_t ctl_mimo_cfg;
  foe_cfg_t ctl_foe_cfg;
  cpr_cfg_t ctl_cpr_cfg;
  fsync_cfg_t ctl_fsync_cfg;
  llr_cfg_t ctl_llr_cfg;
  mimo_ctrl_t ctl_mimo_ctrl = '0;
  foe_ctrl_t ctl_foe_ctrl = '0;
  cpr_ctrl_t ctl_cpr_ctrl = '0;
  fsync_ctrl_t ctl_fsync_ctrl = '0;
  llr_ctrl_t ctl_llr_ctrl = '0;

  logic adc_valid;
  adc_sample_t [Samples-1:0] adc_xi;
  adc_sample_t [Samples-1:0] adc_xq;
  adc_sample_t [Samples-1:0] adc_yi;
  adc_sample_t [Samples-1:0] adc_yq;

  logic tr_mimo_valid;
  sample_t [Pols-1:0][Samples-1:0] tr_mimo_sample;
  beat_tag_t tr_mimo_tag = '0;

  logic mimo_foe_valid;
  symbol_t [Pols-1:0][P-1:0] mimo_foe_symbol;
  beat_tag_t mimo_foe_tag;
  mimo_status_t mimo_ctl_status;
  llr_ring_t llr_mimo_ring;

  freq_t foe_cdc_freq;
  logic foe_cpr_valid;
  polar_t [Pols-1:0][P-1:0] foe_cpr_polar;
  beat_tag_t foe_cpr_tag;
  foe_status_t foe_ctl_status;

  logic cpr_foe_valid;
  logic signed [15:0] cpr_foe_slope;
  logic cpr_fsync_valid;
  symbol_t [Pols-1:0][P-1:0] cpr_fsync_symbol;
  logic [Pols-1:0][P/SubBlockSymbols-1:0] cpr_fsync_marginal;
  beat_tag_t cpr_fsync_tag;
  cpr_status_t cpr_ctl_status;

  logic fsync_mimo_singularity;
  logic fsync_llr_valid;
  symbol_t [Pols-1:0][P-1:0] fsync_llr_symbol;
  logic [P-1:0] fsync_llr_mask;
  logic [P-1:0] fsync_llr_pilot;
  logic [Pols-1:0][P-1:0][1:0] fsync_llr_reference;
  logic fsync_llr_sf_start;
  beat_tag_t fsync_llr_tag;
  fsync_status_t fsync_ctl_status;

  logic llr_fec_valid;
  llr_t [P-1:0][Pols-1:0][3:0] llr_fec_llr;
  logic [P-1:0] llr_fec_mask;
  logic llr_fec_sf_start;
  mode_t llr_fec_mode;
  llr_status_t llr_ctl_status;

  always #5 clk = ~clk;

  chd_adc_player #(
      .Samples(Samples)
  ) u_adc (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_xi   (adc_xi),
      .adc_xq   (adc_xq),
      .adc_yi   (adc_yi),
      .adc_yq   (adc_yq)
  );

  // Raise the ADC codes to the equalizer input level of 128 per axis
  always_comb begin
    tr_mimo_valid = adc_valid;
    for (int n = 0; n < Samples; n++) begin
      tr_mimo_sample[PolX][n].re = SampleWidth'($signed(adc_xi[n])) <<< 2;
      tr_mimo_sample[PolX][n].im = SampleWidth'($signed(adc_xq[n])) <<< 2;
      tr_mimo_sample[PolY][n].re = SampleWidth'($signed(adc_yi[n])) <<< 2;
      tr_mimo_sample[PolY][n].im = SampleWidth'($signed(adc_yq[n])) <<< 2;
    end
  end

  always @(posedge clk) begin
    if (tr_mimo_valid) begin
      tr_mimo_tag.in_beat  <= tr_mimo_tag.in_beat + 1'b1;
      tr_mimo_tag.out_beat <= tr_mimo_tag.out_beat + 1'b1;
    end
  end

  chd_mimo #(
      .SymbolsPerBeat(P)
  ) u_mimo (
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

  chd_cpr #(
      .SymbolsPerBeat(P)
  ) u_cpr (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_dp_reset    (ctl_dp_reset),
      .ctl_dp_commit   (ctl_dp_commit),
      .ctl_cpr_cfg     (ctl_cpr_cfg),
      .ctl_cpr_ctrl    (ctl_cpr_ctrl),
      .foe_cpr_valid   (foe_cpr_valid),
      .foe_cpr_polar   (foe_cpr_polar),
      .foe_cpr_tag     (foe_cpr_tag),
      .cpr_foe_valid   (cpr_foe_valid),
      .cpr_foe_slope   (cpr_foe_slope),
      .cpr_fsync_valid (cpr_fsync_valid),
      .cpr_fsync_symbol  (cpr_fsync_symbol),
      .cpr_fsync_marginal(cpr_fsync_marginal),
      .cpr_fsync_tag     (cpr_fsync_tag),
      .cpr_ctl_status  (cpr_ctl_status)
  );

  chd_fsync #(
      .SymbolsPerBeat(P)
  ) u_fsync (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_reset          (ctl_dp_reset),
      .ctl_dp_commit         (ctl_dp_commit),
      .ctl_fsync_cfg         (ctl_fsync_cfg),
      .ctl_fsync_ctrl        (ctl_fsync_ctrl),
      .cpr_fsync_valid       (cpr_fsync_valid),
      .cpr_fsync_symbol      (cpr_fsync_symbol),
      .cpr_fsync_marginal    (cpr_fsync_marginal),
      .cpr_fsync_tag         (cpr_fsync_tag),
      .fsync_mimo_singularity(fsync_mimo_singularity),
      .fsync_llr_valid       (fsync_llr_valid),
      .fsync_llr_symbol      (fsync_llr_symbol),
      .fsync_llr_mask        (fsync_llr_mask),
      .fsync_llr_pilot       (fsync_llr_pilot),
      .fsync_llr_reference   (fsync_llr_reference),
      .fsync_llr_sf_start    (fsync_llr_sf_start),
      .fsync_llr_tag         (fsync_llr_tag),
      .fsync_ctl_status      (fsync_ctl_status)
  );

  chd_llr #(
      .SymbolsPerBeat(P)
  ) u_llr (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_dp_reset       (ctl_dp_reset),
      .ctl_dp_commit      (ctl_dp_commit),
      .ctl_llr_cfg        (ctl_llr_cfg),
      .ctl_llr_ctrl       (ctl_llr_ctrl),
      .fsync_llr_valid    (fsync_llr_valid),
      .fsync_llr_symbol   (fsync_llr_symbol),
      .fsync_llr_mask     (fsync_llr_mask),
      .fsync_llr_pilot    (fsync_llr_pilot),
      .fsync_llr_reference(fsync_llr_reference),
      .fsync_llr_sf_start (fsync_llr_sf_start),
      .fsync_llr_tag      (fsync_llr_tag),
      .llr_fec_valid      (llr_fec_valid),
      .llr_fec_llr        (llr_fec_llr),
      .llr_fec_mask       (llr_fec_mask),
      .llr_fec_sf_start   (llr_fec_sf_start),
      .llr_fec_mode       (llr_fec_mode),
      .llr_ctl_status     (llr_ctl_status),
      .llr_mimo_ring      (llr_mimo_ring)
  );

  chd_llr_sink #(
      .SymbolsPerBeat(P)
  ) u_sink (
      .clk          (clk),
      .fec_valid    (llr_fec_valid),
      .fec_llr      (llr_fec_llr),
      .fec_data_mask(llr_fec_mask),
      .fec_sf_start (llr_fec_sf_start),
      .fec_mode     (llr_fec_mode)
  );

  string data_dir;
  int settings_file;
  int status_file;
  int mimo_file;
  int cpr_file;
  int fsync_file;
  int notes_file;
  longint unsigned cycle = 0;
  int beats = 0;
  int watchdog_cycles;
  int lock_timeout_beats;
  mode_t mode;
  int cma_threshold;
  int foe_hold_beats = SettleBeats;
  int soft_reset_beat = 0;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) if (tr_mimo_valid) beats <= beats + 1;

  // Read one setting by name
  function automatic int setting(input string name);
    string key;
    int value;
    void'($rewind(settings_file));
    while (!$feof(
        settings_file
    )) begin
      if ($fscanf(settings_file, "%s %d\n", key, value) == 2 && key == name) return value;
    end
    $fatal(1, "tb: setting %s missing", name);
    return 0;
  endfunction

  task automatic note(input string name, input longint value);
    $fdisplay(notes_file, "%s %0d", name, value);
  endtask

  task automatic wait_beats(input int count);
    int target = beats + count;
    while (beats < target) @(posedge clk);
  endtask

  // Log status and boundary symbols
  always @(posedge clk) begin
    if (mimo_foe_valid && status_file != 0) begin
      $fdisplay(status_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                cycle, beats, int'(mimo_ctl_status.error_power[0]),
                int'(mimo_ctl_status.singularity_count), int'(foe_ctl_status.nco_freq),
                int'(foe_ctl_status.coarse_done), int'(cpr_ctl_status.phase_slope),
                int'(fsync_ctl_status.word_found), int'(fsync_ctl_status.locked),
                int'(fsync_ctl_status.quadrant_x), int'(fsync_ctl_status.quadrant_y),
                int'(fsync_ctl_status.slip_count), int'(fsync_ctl_status.pilot_error_count),
                int'(fsync_ctl_status.pilot_count), int'(llr_ctl_status.noise_variance),
                int'(mimo_ctl_status.error_power[1]));
    end
    if (mimo_foe_valid && mimo_file != 0) begin
      $fwrite(mimo_file, "%0d", cycle);
      for (int pol = 0; pol < Pols; pol++)
      for (int n = 0; n < P; n++)
      $fwrite(mimo_file, " %0d %0d", int'(mimo_foe_symbol[pol][n].re),
              int'(mimo_foe_symbol[pol][n].im));
      $fwrite(mimo_file, "\n");
    end
    if (cpr_fsync_valid && cpr_file != 0) begin
      $fwrite(cpr_file, "%0d", cycle);
      for (int pol = 0; pol < Pols; pol++)
      for (int n = 0; n < P; n++)
      $fwrite(cpr_file, " %0d %0d", int'(cpr_fsync_symbol[pol][n].re),
              int'(cpr_fsync_symbol[pol][n].im));
      $fwrite(cpr_file, "\n");
    end
    if (fsync_llr_valid && fsync_file != 0) begin
      $fwrite(fsync_file, "%0d %0d %0d %0d", cycle, fsync_llr_sf_start, fsync_llr_mask,
              fsync_llr_pilot);
      for (int pol = 0; pol < Pols; pol++)
      for (int n = 0; n < P; n++)
      $fwrite(
          fsync_file,
          " %0d %0d %0d",
          int'(fsync_llr_symbol[pol][n].re),
          int'(fsync_llr_symbol[pol][n].im),
          fsync_llr_reference[pol][n]
      );
      $fwrite(fsync_file, "\n");
    end
  end

  // Sequence acquisition controls
  task automatic acquire();
    int start;

    // Hold every loop in reset
    ctl_mimo_ctrl.tap_reset <= 1'b1;
    ctl_mimo_ctrl.update_enable <= 1'b0;
    ctl_mimo_ctrl.rde_enable <= 1'b0;
    ctl_mimo_ctrl.track <= 1'b0;
    ctl_foe_ctrl.fine_enable <= 1'b0;
    ctl_llr_ctrl.frame_locked <= 1'b0;
    ctl_foe_ctrl.loop_reset <= 1'b1;
    ctl_cpr_ctrl.loop_reset <= 1'b1;
    ctl_fsync_ctrl.search_restart <= 1'b1;
    wait_beats(SettleBeats);

    // Run CMA to threshold
    $display("[%0d] CMA run at beat %0d", cycle, beats);
    note("cma_beat", beats);
    ctl_mimo_ctrl.tap_reset <= 1'b0;
    ctl_mimo_ctrl.update_enable <= 1'b1;
    wait_beats(SettleBeats);
    while ((mimo_ctl_status.error_power[0] >= cma_threshold)
        || (mimo_ctl_status.error_power[1] >= cma_threshold)) begin
      @(posedge clk);
    end
    $display("[%0d] CMA converged at beat %0d, error power %0d and %0d", cycle, beats,
             int'(mimo_ctl_status.error_power[0]), int'(mimo_ctl_status.error_power[1]));
    note("cma_done_beat", beats);
    ctl_mimo_ctrl.rde_enable <= (mode == Mode16qam);
    ctl_mimo_ctrl.track <= 1'b1;

    // Load the coarse estimate
    wait_beats(foe_hold_beats);
    @(posedge clk);
    ctl_foe_ctrl.loop_reset  <= 1'b0;
    ctl_foe_ctrl.coarse_load <= 1'b1;
    @(posedge clk);
    ctl_foe_ctrl.coarse_load <= 1'b0;
    note("coarse_load_beat", beats);
    start = beats;
    while (!foe_ctl_status.coarse_done) begin
      @(posedge clk);
      if (beats - start > lock_timeout_beats) $fatal(1, "tb: coarse_done never came");
    end
    $display("[%0d] coarse estimate loaded at beat %0d, NCO %0d", cycle, beats,
             int'(foe_ctl_status.nco_freq));
    note("coarse_done_beat", beats);
    note("coarse_freq", $signed(foe_ctl_status.nco_freq));

    // Close and settle fine loop
    ctl_foe_ctrl.fine_enable <= 1'b1;
    ctl_cpr_ctrl.loop_reset  <= 1'b0;
    wait_beats(SettleBeats);

    // Search for the training word
    ctl_fsync_ctrl.search_restart <= 1'b0;
    note("search_beat", beats);
    start = beats;
    $display("[%0d] frame search from beat %0d", cycle, beats);
    while (!fsync_ctl_status.locked) begin
      @(posedge clk);
      if (beats - start > lock_timeout_beats) begin
        $display("[%0d] no frame lock after %0d beats of search", cycle, beats - start);
        note("lock_beat", -1);
        return;
      end
    end
    $display("[%0d] frame lock at beat %0d", cycle, beats);
    note("lock_beat", beats);
    ctl_llr_ctrl.frame_locked <= 1'b1;
  endtask

  // Soft reset and reacquire
  task automatic soft_reset();
    while (beats < soft_reset_beat) @(posedge clk);
    $display("[%0d] soft reset in traffic at beat %0d", cycle, beats);
    ctl_dp_reset <= 1'b1;
    repeat (20) @(posedge clk);
    ctl_dp_reset <= 1'b0;
    acquire();
  endtask

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "tb: +data_dir missing");
    settings_file = $fopen({data_dir, "/settings.txt"}, "r");
    if (settings_file == 0) $fatal(1, "tb: cannot open settings.txt");
    status_file = $fopen({data_dir, "/status.txt"}, "w");
    mimo_file = $fopen({data_dir, "/mimo.txt"}, "w");
    cpr_file = $fopen({data_dir, "/cpr.txt"}, "w");
    fsync_file = $fopen({data_dir, "/fsync.txt"}, "w");
    notes_file = $fopen({data_dir, "/notes.txt"}, "w");
    watchdog_cycles = setting("watchdog_cycles");
    lock_timeout_beats = setting("lock_timeout_beats");
    mode = mode_t'(setting("mode"));
    cma_threshold = (mode == Mode16qam) ? CmaThreshold16qam : CmaThreshold;
    if ($value$plusargs("soft_reset_beat=%d", soft_reset_beat)) begin
      $display("[%0d] soft reset at beat %0d", cycle, soft_reset_beat);
    end
    if ($value$plusargs("foe_hold_beats=%d", foe_hold_beats)) begin
      $display("[%0d] FOE hold set to %0d beats", cycle, foe_hold_beats);
    end
    if ($value$plusargs("cma_threshold=%d", cma_threshold)) begin
      $display("[%0d] CMA exit threshold set to %0d", cycle, cma_threshold);
    end
    u_adc.open_files({data_dir, "/adc.hex"}, {data_dir, "/adc_log.txt"});
    u_sink.open_file({data_dir, "/llr.txt"});
    u_sink.expect_mode(mode);

    // Set registers to reset values
    ctl_mimo_cfg = '0;
    ctl_mimo_cfg.mode = mode;
    ctl_mimo_cfg.mu_cma_shift = 4'd8;
    ctl_mimo_cfg.mu_rde_shift = 4'd10;
    ctl_mimo_cfg.mu_qam_shift = 4'd10;
    ctl_mimo_cfg.singularity_window_log2 = 5'd8;
    ctl_mimo_cfg.singularity_threshold = 8'd192;
    ctl_mimo_cfg.reseed_enable = 1'b1;
    ctl_foe_cfg.mode = mode;
    ctl_foe_cfg.kp_shift = 4'd4;
    ctl_foe_cfg.ki_shift = 4'd7;
    ctl_foe_cfg.coarse_beats_log2 = 4'd8;
    ctl_cpr_cfg.mode = mode;
    ctl_fsync_cfg.mode = mode;
    ctl_fsync_cfg.diff_decode = 1'b0;
    ctl_fsync_cfg.detect_threshold = 6'd48;
    ctl_fsync_cfg.missing_limit = 4'd3;
    ctl_llr_cfg.mode = mode;
    ctl_llr_cfg.diff_decode = 1'b0;
    $display("[%0d] P %0d, mode %0d, watchdog %0d cycles", cycle, P, mode, watchdog_cycles);

    // Reset, then commit at once
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ctl_dp_commit.request   <= 1'b1;
    ctl_dp_commit.immediate <= 1'b1;
    @(posedge clk);
    ctl_dp_commit <= '0;

    fork
      u_adc.play(1 << 30);
      begin
        acquire();
        if (soft_reset_beat > 0) soft_reset();
      end
    join_any
    wait (u_adc.file_ended);
    repeat (400) @(posedge clk);

    note("beats_played", u_adc.beats_played);
    note("llr_beats", u_sink.beats);
    note("sink_mismatches", u_sink.mismatches);
    note("fsync_slip_count", fsync_ctl_status.slip_count);
    note("fsync_pilot_error_count", fsync_ctl_status.pilot_error_count);
    note("fsync_pilot_count", fsync_ctl_status.pilot_count);
    note("singularity_count", mimo_ctl_status.singularity_count);
    $fclose(status_file);
    $fclose(mimo_file);
    $fclose(cpr_file);
    $fclose(fsync_file);
    $fclose(notes_file);
    u_sink.close_file();
    $display("[%0d] %0d beats played, %0d LLR beats", cycle, u_adc.beats_played, u_sink.beats);
    $finish;
  end

  // Stop at the cycle watchdog
  initial begin
    wait (rst_n);
    while (cycle < watchdog_cycles) @(posedge clk);
    $fatal(1, "tb: watchdog after %0d cycles", cycle);
  end

endmodule
