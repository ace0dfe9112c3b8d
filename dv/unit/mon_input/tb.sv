// Input SNR testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int S = 2 * P;
  localparam int WatchdogCycles = 1_000_000;
  localparam int BeatsPerWindow = 2 ** 16 / S;
  localparam int SettleCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  always #1 clk = ~clk;

  mon_cfg_t cfg;
  mon_ctrl_t ctrl;
  hist_request_t request;
  hist_response_t response;
  logic adc_valid;
  adc_sample_t [Lanes-1:0][S-1:0] adc_sample;
  llr_status_t llr_status;
  fsync_status_t fsync_status;
  mon_status_t status;

  logic m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready;
  logic [3:0] m_axi_awid, m_axi_awcache;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize, m_axi_awprot;
  logic [  1:0] m_axi_awburst;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;

  chd_mon #(
      .SymbolsPerBeat(P)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_reset         (ctl_dp_reset),
      .ctl_mon_cfg          (cfg),
      .ctl_mon_ctrl         (ctrl),
      .ctl_mon_hist_request (request),
      .mon_ctl_hist_response(response),
      .adc_mon_valid        (adc_valid),
      .adc_mon_sample       (adc_sample),
      .fe_mon_valid         (1'b0),
      .fe_mon_sample        ('0),
      .tr_mon_valid         (1'b0),
      .tr_mon_sample        ('0),
      .mimo_mon_valid       (1'b0),
      .mimo_mon_symbol      ('0),
      .cpr_mon_valid        (1'b0),
      .cpr_mon_symbol       ('0),
      .llr_mon_status       (llr_status),
      .fsync_mon_status     (fsync_status),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (1'b1),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (1'b1),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (1'b0),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (4'd0),
      .m_axi_bresp          (2'd0),
      .mon_ctl_status       (status)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  string data_dir;
  int sample_file;
  int result_file;
  logic [8*S-1:0] lane_word;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Drive noise on idle cycles, so nothing depends on held data.
  task automatic idle_cycle();
    @(negedge clk);
    adc_valid = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < S; index++) begin
        adc_sample[lane][index] = adc_sample_t'($urandom);
      end
    end
  endtask

  // Play beats with random gaps
  task automatic play_beat(output bit ended);
    ended = 0;
    if ($urandom_range(99) < 20) idle_cycle();
    @(negedge clk);
    for (int lane = 0; lane < Lanes; lane++) begin
      if ($fscanf(sample_file, "%h\n", lane_word) != 1) begin
        ended = 1;
        adc_valid = 0;
        return;
      end
      adc_sample[lane] = lane_word;
    end
    adc_valid = 1;
  endtask

  initial begin
    bit ended;
    int beats;
    int windows;

    cfg = '0;
    ctrl = '0;
    request = '0;
    llr_status = '0;
    fsync_status = '0;
    adc_valid = 0;
    adc_sample = '0;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "no +data_dir");
    sample_file = $fopen({data_dir, "/adc.hex"}, "r");
    if (sample_file == 0) $fatal(1, "cannot open %s/adc.hex", data_dir);
    result_file = $fopen({data_dir, "/input_snr.txt"}, "w");
    repeat (4) @(negedge clk);
    rst_n = 1;

    $display("mon_input: P = %0d, %0d beats per window", P, BeatsPerWindow);
    check(status.input_snr_db_q8 == 0, "MON_INPUT_SNR is zero before the first window");

    // Read the figure per window
    beats   = 0;
    windows = 0;
    forever begin
      play_beat(ended);
      if (ended) break;
      beats++;
      if (beats % BeatsPerWindow == 0) begin
        repeat (SettleCycles) idle_cycle();
        windows++;
        $fwrite(result_file, "%0d\n", status.input_snr_db_q8);
        $display("mon_input: window %0d, MON_INPUT_SNR %0.3f dB", windows,
                 status.input_snr_db_q8 / 256.0);
      end
    end
    check(windows > 0, "at least one window was played");

    // Check a silent window
    $display("mon_input: a window of zero samples");
    for (int beat = 0; beat < BeatsPerWindow; beat++) begin
      @(negedge clk);
      adc_valid  = 1;
      adc_sample = '0;
    end
    repeat (SettleCycles) idle_cycle();
    check(status.input_snr_db_q8 == 0, $sformatf(
          "no signal reads 0 dB (read %0d)", status.input_snr_db_q8));

    // Check the soft reset
    $display("mon_input: soft reset");
    for (int beat = 0; beat < BeatsPerWindow / 2; beat++) begin
      @(negedge clk);
      adc_valid  = 1;
      adc_sample = {Lanes * S{adc_sample_t'(10)}};
    end
    @(negedge clk);
    adc_valid = 0;
    ctl_dp_reset = 1;
    repeat (3) @(negedge clk);
    ctl_dp_reset = 0;
    check(status.input_snr_db_q8 == 0, "soft reset clears MON_INPUT_SNR");
    for (int beat = 0; beat < BeatsPerWindow - 1; beat++) begin
      @(negedge clk);
      adc_valid = 1;
    end
    repeat (SettleCycles) idle_cycle();
    check(status.input_snr_db_q8 == 0, "the window restarts at the soft reset");
    @(negedge clk);
    adc_valid = 1;
    repeat (SettleCycles) idle_cycle();
    check(status.input_snr_db_q8 != 0, "the restarted window ends after its own beats");

    $fclose(result_file);
    $display("%0d checks, %0d failed", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
