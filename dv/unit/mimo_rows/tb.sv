// Equalizer row test testbench

module tb
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int TapBits = Filters * Taps * 2 * TapWidth;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear;
  logic [7:0] threshold;
  tap_t [Filters-1:0][Taps-1:0] tap;
  logic rows_parallel;

  chd_mimo_rows dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .threshold    (threshold),
      .tap          (tap),
      .rows_parallel(rows_parallel)
  );

  always #1 clk = ~clk;

  string data_dir;
  int stim_file;
  int cycles;
  int errors = 0;
  int checks = 0;
  int passes = 0;

  initial begin
    int code;
    int clear_in;
    int threshold_in;
    int expected;
    logic [TapBits-1:0] word;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "missing +data_dir");
    stim_file = $fopen({data_dir, "/stim.txt"}, "r");
    if (stim_file == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);
    code = $fscanf(stim_file, "%d\n", cycles);
    $display("rows tb: %0d cycles", cycles);
    clear = 1'b0;
    threshold = '0;
    tap = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      code = $fscanf(stim_file, "%d %d %d %h\n", clear_in, threshold_in, expected, word);
      if (code != 4) $fatal(1, "stim line %0d unparsed (%0d fields)", cycle, code);

      // Compare the flag of this cycle, then drive the inputs
      checks++;
      passes += int'(rows_parallel);
      if (rows_parallel !== expected[0]) begin
        if (errors < 20) begin
          $error("cycle %0d: rows_parallel %b, expected %0d", cycle, rows_parallel, expected);
        end
        errors++;
      end
      clear = clear_in[0];
      threshold = 8'(threshold_in);
      tap = word;
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        $display("cycle %0d: %0d checks, %0d passes, %0d errors", cycle, checks, passes, errors);
      end
    end
    $display("rows tb: %0d checks, %0d with parallel rows, %0d errors", checks, passes, errors);
    if (errors == 0 && checks > 0 && passes > 0) begin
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
