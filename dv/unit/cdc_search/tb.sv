// Band centre search testbench

module tb #(
    parameter int SymbolsPerBeat = 16
);
  import chd_pkg::*;

  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int Points = 2 * Samples;
  localparam int BandBins = 3 * SymbolsPerBeat / 8;
  localparam int Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  commit_t ctl_dp_commit = '0;
  cdc_cfg_t ctl_cdc_cfg;
  cdc_ctrl_t ctl_cdc_ctrl = '0;
  logic fe_cdc_valid = 1'b0;
  sample_t [Pols-1:0][Samples-1:0] fe_cdc_sample = '0;
  beat_tag_t fe_cdc_tag = '0;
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
      .tr_cdc_valid     (1'b0),
      .tr_cdc_tau       ('0),
      .tr_cdc_slip      (SlipNone),
      .foe_cdc_freq     ('0),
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
  int block_file;
  int decide_file;
  int cycle = 0;
  int decisions = 0;
  int blocks_entered = 0;

  // Log window block tags
  always @(posedge clk) begin
    if (rst_n && dut.u_search.block_valid && dut.u_search.entering) begin
      $fdisplay(block_file, "%0d %0d %0d", cycle, dut.forward_tag[PolX].in_beat, decisions);
      blocks_entered++;
    end
  end

  // Log every search decision
  always @(posedge clk) begin
    int centre_before;
    if (rst_n && dut.u_search.state_q.name() == "SearchDecide") begin
      centre_before = int'($signed(dut.u_search.centre_q));
      @(negedge clk);
      $fdisplay(decide_file, "%0d %0d %0d %0d %0d %0d %0d", cycle, decisions, centre_before,
                int'($signed(cdc_ctl_status.centre)), dut.u_search.upper, dut.u_search.lower,
                dut.u_search.done);
      $display("tb: step %0d at cycle %0d, centre %0d to %0d, upper %0d lower %0d%s", decisions,
               cycle, centre_before, int'($signed(cdc_ctl_status.centre)), dut.u_search.upper,
               dut.u_search.lower, dut.u_search.done ? ", search stopped" : "");
      decisions++;
    end
  end

  initial begin
    int cycles;
    int blocks_log2;
    int valid;
    int search;
    int re;
    int im;

    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "tb: +data_dir missing");
    stim_file   = $fopen({data_dir, "/stim.txt"}, "r");
    block_file  = $fopen({data_dir, "/blocks.txt"}, "w");
    decide_file = $fopen({data_dir, "/decisions.txt"}, "w");
    if (stim_file == 0 || block_file == 0 || decide_file == 0) begin
      $fatal(1, "tb: cannot open the files in %s", data_dir);
    end
    if ($fscanf(stim_file, "%d %d", cycles, blocks_log2) != 2) $fatal(1, "tb: stim.txt header");
    $display("tb: %0d cycles at P = %0d, %0d blocks per step", cycles, SymbolsPerBeat,
             1 << blocks_log2);

    // Configure, reset and commit
    ctl_cdc_cfg = '0;
    ctl_cdc_cfg.sample_rate_mhz = 18'd128000;
    ctl_cdc_cfg.wavelength_pm = 16'd50000;
    ctl_cdc_cfg.centre_enable = 1'b1;
    ctl_cdc_cfg.centre_blocks_log2 = 3'(blocks_log2);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctl_dp_commit.request = 1'b1;
    ctl_dp_commit.immediate = 1'b1;
    @(negedge clk);
    ctl_dp_commit = '0;

    // Play beats and search levels
    for (cycle = 0; cycle < cycles; cycle++) begin
      if ($fscanf(stim_file, "%d %d", valid, search) != 2) $fatal(1, "tb: cycle %0d", cycle);
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n < Samples; n++) begin
          if ($fscanf(stim_file, "%d %d", re, im) != 2) $fatal(1, "tb: samples of %0d", cycle);
          fe_cdc_sample[pol][n].re = SampleWidth'(re);
          fe_cdc_sample[pol][n].im = SampleWidth'(im);
        end
      end
      fe_cdc_valid = valid[0];
      ctl_cdc_ctrl.centre_search = search[0];
      if (valid != 0) fe_cdc_tag.in_beat = fe_cdc_tag.in_beat + 1'b1;
      if (cycle % 2000 == 0) begin
        $display("tb: cycle %0d, centre %0d, stopped %0d", cycle, int'($signed
                 (cdc_ctl_status.centre)), cdc_ctl_status.centre_done);
      end
      @(negedge clk);
    end
    $fclose(block_file);
    $fclose(decide_file);
    $display("tb: %0d decisions over %0d blocks, centre %0d, stopped %0d", decisions,
             blocks_entered, int'($signed(cdc_ctl_status.centre)), cdc_ctl_status.centre_done);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb: watchdog after %0d cycles", Watchdog);
  end

endmodule
