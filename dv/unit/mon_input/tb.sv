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

  `include "../mon_common/mon_dut.svh"

  string data_dir;
  int sample_file;
  int result_file;
  logic [8*S-1:0] lane_word;

  // Accept every capture write
  assign m_axi_awready = 1'b1;
  assign m_axi_wready  = 1'b1;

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
    cpr_valid = 0;
    cpr_symbol = '0;
    m_axi_bvalid = 0;
    m_axi_bresp = 0;
    m_axi_bid = 0;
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
