// Dispersion compensator testbench

module tb #(
    parameter int SymbolsPerBeat = 16
);
  import chd_pkg::*;

  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int Points = 2 * Samples;
  localparam int Entries = Points / 2 + 1;
  localparam int BandBins = 3 * SymbolsPerBeat / 8;
  localparam int Watchdog = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset;
  commit_t ctl_dp_commit;
  cdc_cfg_t ctl_cdc_cfg;
  cdc_ctrl_t ctl_cdc_ctrl;
  logic fe_cdc_valid;
  sample_t [Pols-1:0][Samples-1:0] fe_cdc_sample;
  beat_tag_t fe_cdc_tag;
  logic tr_cdc_valid;
  tau_t tr_cdc_tau;
  slip_t tr_cdc_slip;
  freq_t foe_cdc_freq;
  logic cdc_tr_valid;
  sample_t [Pols-1:0][Samples:0] cdc_tr_sample;
  slip_t cdc_tr_window;
  beat_tag_t cdc_tr_tag;
  logic cdc_tr_edge_valid;
  spectrum_t [Pols-1:0][BandBins-1:0] cdc_tr_edge_low;
  spectrum_t [Pols-1:0][BandBins-1:0] cdc_tr_edge_high;
  cdc_status_t cdc_ctl_status;

  chd_cdc #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) dut (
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

  always #5 clk = ~clk;

  string data_dir;
  int stim_file;
  int cfg_file;
  int out_file;
  int edge_file;
  int status_file;
  int bank_file;
  int dump_file;
  int checks = 0;
  int failures = 0;
  int cycle = 0;
  int tolerance_out;
  int tolerance_edge;
  int worst_out = 0;
  int worst_edge = 0;

  int next_out_cycle;
  int next_edge_cycle;

  task automatic read_config();
    int wavelength;
    int rate;
    int centre;
    int blocks_log2;
    if ($fscanf(cfg_file, "%d %d %d %d", wavelength, rate, centre, blocks_log2) != 4) begin
      $fatal(1, "cfg.txt: short configuration record");
    end
    ctl_cdc_cfg.wavelength_pm = 16'(wavelength);
    ctl_cdc_cfg.sample_rate_mhz = 18'(rate);
    ctl_cdc_cfg.centre_enable = centre[0];
    ctl_cdc_cfg.centre_blocks_log2 = 3'(blocks_log2);
  endtask

  // Measure distance in sixteenths
  function automatic int distance(int actual, int expected_sixteenths);
    int difference;
    difference = actual * 16 - expected_sixteenths;
    return difference < 0 ? -difference : difference;
  endfunction

  task automatic check_outputs();
    int tag;
    int window;
    int expected;
    int error;

    if (next_out_cycle == cycle) begin
      checks++;
      void'($fscanf(out_file, "%d %d", tag, window));
      if (!cdc_tr_valid) begin
        $error("cycle %0d: output block missing", cycle);
        failures++;
      end
      if (cdc_tr_tag.in_beat != beat_number_t'(tag) || cdc_tr_window != slip_t'(window)) begin
        $error("cycle %0d: tag %0d window %0d, expected %0d %0d", cycle, int'(cdc_tr_tag.in_beat),
               cdc_tr_window, tag, window);
        failures++;
      end
      $fwrite(dump_file, "%0d %0d %0d", cycle, int'(cdc_tr_tag.in_beat), cdc_tr_window);
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n <= Samples; n++) begin
          void'($fscanf(out_file, "%d", expected));
          error = distance($signed(cdc_tr_sample[pol][n].re), expected);
          worst_out = error > worst_out ? error : worst_out;
          if (error > tolerance_out) begin
            $error("cycle %0d: pol %0d sample %0d I %0d, expected %0d/16", cycle, pol, n,
                   int'(cdc_tr_sample[pol][n].re), expected);
            failures++;
          end
          void'($fscanf(out_file, "%d", expected));
          error = distance($signed(cdc_tr_sample[pol][n].im), expected);
          worst_out = error > worst_out ? error : worst_out;
          if (error > tolerance_out) begin
            $error("cycle %0d: pol %0d sample %0d Q %0d, expected %0d/16", cycle, pol, n,
                   int'(cdc_tr_sample[pol][n].im), expected);
            failures++;
          end
          $fwrite(dump_file, " %0d %0d", int'(cdc_tr_sample[pol][n].re),
                  int'(cdc_tr_sample[pol][n].im));
        end
      end
      $fwrite(dump_file, "\n");
      if ($fscanf(out_file, "%d", next_out_cycle) != 1) begin
        next_out_cycle = -1;
      end
    end else if (cdc_tr_valid) begin
      $error("cycle %0d: unexpected output block", cycle);
      failures++;
    end

    if (next_edge_cycle == cycle) begin
      checks++;
      if (!cdc_tr_edge_valid) begin
        $error("cycle %0d: band edge missing", cycle);
        failures++;
      end
      for (int side = 0; side < 2; side++) begin
        for (int pol = 0; pol < Pols; pol++) begin
          for (int bin = 0; bin < BandBins; bin++) begin
            spectrum_t value;
            value = side == 0 ? cdc_tr_edge_low[pol][bin] : cdc_tr_edge_high[pol][bin];
            void'($fscanf(edge_file, "%d", expected));
            error = distance($signed(value.re), expected);
            worst_edge = error > worst_edge ? error : worst_edge;
            if (error > tolerance_edge) begin
              $error("cycle %0d: edge %0d pol %0d bin %0d re %0d, expected %0d/16", cycle, side,
                     pol, bin, int'(value.re), expected);
              failures++;
            end
            void'($fscanf(edge_file, "%d", expected));
            error = distance($signed(value.im), expected);
            worst_edge = error > worst_edge ? error : worst_edge;
            if (error > tolerance_edge) begin
              $error("cycle %0d: edge %0d pol %0d bin %0d im %0d, expected %0d/16", cycle, side,
                     pol, bin, int'(value.im), expected);
              failures++;
            end
          end
        end
      end
      if ($fscanf(edge_file, "%d", next_edge_cycle) != 1) begin
        next_edge_cycle = -1;
      end
    end else if (cdc_tr_edge_valid) begin
      $error("cycle %0d: unexpected band edge", cycle);
      failures++;
    end
  endtask

  // Check status and bank
  task automatic check_status();
    int when;
    int busy;
    int cd_active;
    int centre;
    int phase;
    if ($fscanf(
            status_file, "%d %d %d %d", when, busy, cd_active, centre
        ) != 4 || when != cycle) begin
      $fatal(1, "expect_status.txt: record for cycle %0d unreadable", cycle);
    end
    checks++;
    // Check no transform saturation
    if (cdc_ctl_status.fft_saturated != '0) begin
      $error("cycle %0d: fft_saturated %b on traffic that fits", cycle,
             int'(cdc_ctl_status.fft_saturated));
      failures++;
    end
    if (cdc_ctl_status.coef_busy != busy[0] || cdc_ctl_status.cd_active != cd_t'(cd_active)) begin
      $error("cycle %0d: coef_busy %0b cd_active %0d, expected %0d %0d", cycle,
             int'(cdc_ctl_status.coef_busy), int'(cdc_ctl_status.cd_active), busy, cd_active);
      failures++;
    end
    if (cdc_ctl_status.centre != CentreWidth'(centre)) begin
      $error("cycle %0d: centre %0d, expected %0d", cycle, $signed(cdc_ctl_status.centre), centre);
      failures++;
    end
    if ($fscanf(bank_file, "%d", when) != 1 || when != cycle) begin
      $fatal(1, "expect_bank.txt: record for cycle %0d unreadable", cycle);
    end
    for (int entry = 0; entry < Entries; entry++) begin
      void'($fscanf(bank_file, "%d", phase));
      if (dut.u_coef.coef_phase[entry] != 16'(phase)) begin
        $error("cycle %0d: bank entry %0d phase %0d, expected %0d", cycle, entry,
               dut.u_coef.coef_phase[entry], phase);
        failures++;
      end
    end
  endtask

  initial begin
    int cycles;
    int valid;
    int reset;
    int commit;
    int cd;
    int strobe;
    int tau;
    int slip;
    int freq;
    int track;
    int re;
    int im;

    if (!$value$plusargs("data_dir=%s", data_dir)) begin
      $fatal(1, "no +data_dir");
    end
    stim_file   = $fopen({data_dir, "/stim.txt"}, "r");
    cfg_file    = $fopen({data_dir, "/cfg.txt"}, "r");
    out_file    = $fopen({data_dir, "/expect_out.txt"}, "r");
    edge_file   = $fopen({data_dir, "/expect_edge.txt"}, "r");
    status_file = $fopen({data_dir, "/expect_status.txt"}, "r");
    bank_file   = $fopen({data_dir, "/expect_bank.txt"}, "r");
    dump_file   = $fopen({data_dir, "/out_dump.txt"}, "w");
    if (stim_file == 0 || cfg_file == 0 || out_file == 0 || edge_file == 0 || status_file == 0
        || bank_file == 0 || dump_file == 0) begin
      $fatal(1, "cannot open the files in %s", data_dir);
    end
    if ($fscanf(stim_file, "%d %d %d", cycles, tolerance_out, tolerance_edge) != 3) begin
      $fatal(1, "stim.txt: no header");
    end
    if ($fscanf(out_file, "%d", next_out_cycle) != 1) next_out_cycle = -1;
    if ($fscanf(edge_file, "%d", next_edge_cycle) != 1) next_edge_cycle = -1;

    read_config();
    ctl_dp_reset = 1'b0;
    ctl_dp_commit = '0;
    ctl_cdc_ctrl = '0;
    fe_cdc_valid = 1'b0;
    fe_cdc_sample = '0;
    fe_cdc_tag = '0;
    tr_cdc_valid = 1'b0;
    tr_cdc_tau = '0;
    tr_cdc_slip = SlipNone;
    foe_cdc_freq = '0;

    repeat (3) @(negedge clk);
    $display("cdc: %0d cycles at P = %0d, tolerance %0d/16 and %0d/16 LSB", cycles, SymbolsPerBeat,
             tolerance_out, tolerance_edge);

    // Release reset at cycle 0
    rst_n = 1'b1;
    for (cycle = 0; cycle < cycles; cycle++) begin
      if ($fscanf(
              stim_file,
              "%d %d %d %d %d %d %d %d %d",
              valid,
              reset,
              commit,
              cd,
              strobe,
              tau,
              slip,
              freq,
              track
          ) != 9) begin
        $fatal(1, "stim.txt: cycle %0d unreadable", cycle);
      end
      fe_cdc_valid = valid[0];
      ctl_dp_reset = reset[0];
      ctl_cdc_ctrl.cd_ps_nm = cd_t'(cd);
      tr_cdc_valid = strobe[0];
      tr_cdc_tau = tau_t'(tau);
      tr_cdc_slip = slip_t'(slip);
      foe_cdc_freq = freq_t'(freq);
      ctl_cdc_ctrl.centre_track = track[0];
      ctl_dp_commit = '0;
      if (commit != 0) begin
        read_config();
        ctl_dp_commit.request   = 1'b1;
        ctl_dp_commit.immediate = 1'b1;
      end
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n < Samples; n++) begin
          if ($fscanf(stim_file, "%d %d", re, im) != 2) begin
            $fatal(1, "stim.txt: cycle %0d samples unreadable", cycle);
          end
          fe_cdc_sample[pol][n].re = SampleWidth'(re);
          fe_cdc_sample[pol][n].im = SampleWidth'(im);
        end
      end
      if (valid != 0) begin
        fe_cdc_tag.in_beat = fe_cdc_tag.in_beat + 1'b1;
      end
      #1;
      check_outputs();
      check_status();
      if (cycle % 200 == 0) begin
        $display("cdc: cycle %0d, %0d checks, %0d failures", cycle, checks, failures);
      end
      @(negedge clk);
    end

    $fclose(dump_file);
    if (next_out_cycle != -1 || next_edge_cycle != -1) begin
      $error("expected blocks left unchecked (output %0d, edge %0d)", next_out_cycle,
             next_edge_cycle);
      failures++;
    end
    $display("cdc: worst output error %0d/16 LSB, worst band-edge error %0d/16 LSB", worst_out,
             worst_edge);
    $display("cdc: %0d checks, %0d failures", checks, failures);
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
