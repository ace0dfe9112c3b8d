// chd_tr detector S-curve testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int S = 2 * P;
  localparam int B = 3 * P / 8;
  localparam int MaxBeats = 2048;
  localparam int WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  `include "../tr_common/tr_dut.svh"

  // Stimulus and expected values
  int edge_data[MaxBeats][4*2*B];
  int expected_error[MaxBeats];
  int expected_real[MaxBeats];
  int expected_metric[MaxBeats];
  int expected_metric_valid[MaxBeats];
  int beats;
  int metric_shift;
  string data_dir;

  initial begin
    int handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "tr: no +data_dir");
    handle = $fopen({data_dir, "/config.txt"}, "r");
    if (handle == 0) $fatal(1, "tr: cannot open config.txt");
    if ($fscanf(handle, "%d %d", beats, metric_shift) != 2) $fatal(1, "tr: bad config.txt");
    $fclose(handle);
    if (beats > MaxBeats) $fatal(1, "tr: too many band edges");
    handle = $fopen({data_dir, "/edges.txt"}, "r");
    if (handle == 0) $fatal(1, "tr: cannot open edges.txt");
    for (int beat = 0; beat < beats; beat++) begin
      for (int index = 0; index < 4 * 2 * B; index++) begin
        if ($fscanf(handle, "%d", edge_data[beat][index]) != 1) $fatal(1, "tr: short edges.txt");
      end
    end
    $fclose(handle);
    handle = $fopen({data_dir, "/expected.txt"}, "r");
    if (handle == 0) $fatal(1, "tr: cannot open expected.txt");
    for (int beat = 0; beat < beats; beat++) begin
      if ($fscanf(
              handle,
              "%d %d %d %d",
              expected_error[beat],
              expected_real[beat],
              expected_metric[beat],
              expected_metric_valid[beat]
          ) != 4) begin
        $fatal(1, "tr: short expected.txt");
      end
    end
    $fclose(handle);
    $display("tr: %0d band edges, P = %0d, metric_shift %0d", beats, P, metric_shift);
  end

  // Drive edges with random gaps
  int sent;

  initial begin
    idle_inputs();
    sent = 0;
    #1;
    ctl_tr_cfg.kp_shift = 4'd6;
    ctl_tr_cfg.ki_shift = 4'd12;
    ctl_tr_cfg.metric_shift = 4'(metric_shift);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    while (sent < beats) begin
      @(negedge clk);
      cdc_tr_edge_valid = 1'b1;
      for (int pol = 0; pol < Pols; pol++) begin
        for (int bin = 0; bin < B; bin++) begin
          automatic int base = (pol * B + bin) * 4;
          cdc_tr_edge_low[pol][bin].re  = SpectrumWidth'(edge_data[sent][base]);
          cdc_tr_edge_low[pol][bin].im  = SpectrumWidth'(edge_data[sent][base+1]);
          cdc_tr_edge_high[pol][bin].re = SpectrumWidth'(edge_data[sent][base+2]);
          cdc_tr_edge_high[pol][bin].im = SpectrumWidth'(edge_data[sent][base+3]);
        end
      end
      sent++;
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(
            1, 3
        )) begin
          @(negedge clk);
          cdc_tr_edge_valid = 1'b0;
        end
      end
    end
    @(negedge clk);
    cdc_tr_edge_valid = 1'b0;
  end

  // Compare error and metric
  int received;
  int checks;
  int failures;
  int cycle;

  always @(posedge clk) begin
    if (rst_n && dut.u_detect.error_valid) begin
      if (received >= beats) begin
        failures++;
        $error("tr: more detector outputs than band edges");
      end else begin
        if (int'(dut.u_detect.error) != expected_error[received]) begin
          failures++;
          $error("tr: edge %0d error %0d, expected %0d", received, dut.u_detect.error,
                 expected_error[received]);
        end
        if (int'(dut.u_detect.error_real) != expected_real[received]) begin
          failures++;
          $error("tr: edge %0d real part %0d, expected %0d", received, dut.u_detect.error_real,
                 expected_real[received]);
        end
        if (int'(tr_ctl_status.metric) != expected_metric[received]) begin
          failures++;
          $error("tr: edge %0d metric %0d, expected %0d", received, int'(tr_ctl_status.metric),
                 expected_metric[received]);
        end
        if (int'(tr_ctl_status.metric_valid) != expected_metric_valid[received]) begin
          failures++;
          $error("tr: edge %0d metric_valid %0d, expected %0d", received,
                 int'(tr_ctl_status.metric_valid), expected_metric_valid[received]);
        end
        checks += 4;
      end
      received++;
      if (received % 256 == 0) $display("tr: %0d of %0d band edges checked", received, beats);
    end
    if (rst_n && tr_cdc_valid) begin
      failures++;
      $error("tr: strobe with the loop disabled");
    end
  end

  // Watchdog and verdict
  initial begin
    received = 0;
    checks = 0;
    failures = 0;
    cycle = 0;
    wait (rst_n);
    while (received < beats) begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "tr: watchdog, %0d of %0d outputs", received, beats);
    end
    repeat (40) @(posedge clk);
    if (tr_mimo_valid) begin
      failures++;
      $error("tr: output beat without blocks");
    end
    $display("tr: %0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks > 0 && received == beats) begin
      $display("TEST PASSED");
    end else begin
      $error("tr: TEST FAILED");
    end
    $finish;
  end

endmodule
