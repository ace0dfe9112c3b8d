// Carrier recovery output log

module chd_carrier_log
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input logic clk,
    input logic cpr_fsync_valid,
    input logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] cpr_fsync_symbol
);

  longint unsigned cycle;
  int file = 0;
  int settings;
  string data_dir;
  string name;
  longint value;
  bit wanted;

  // Open only when the settings ask for it, because a P = 128 log grows by 1.5 kB a beat.
  initial begin
    cycle = 0;
    wanted = 0;
    if (!$value$plusargs("data_dir=%s", data_dir)) data_dir = ".";
    settings = $fopen({data_dir, "/settings.txt"}, "r");
    if (settings != 0) begin
      while ($fscanf(settings, "%s %d\n", name, value) == 2) begin
        if (name == "carrier_log" && value != 0) wanted = 1;
      end
      $fclose(settings);
    end
    if (wanted) begin
      file = $fopen({data_dir, "/carrier.txt"}, "w");
      if (file == 0) $fatal(1, "carrier log: cannot open %s/carrier.txt", data_dir);
      $fwrite(file, "carrier_log %0d %0d %0d\n", SymbolsPerBeat, Pols, $bits(symbol_t));
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Log every output beat
  always @(posedge clk) begin
    if (file != 0 && cpr_fsync_valid === 1'b1) begin
      $fwrite(file, "%0d %h\n", cycle, cpr_fsync_symbol);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

bind chd_cpr chd_carrier_log #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_carrier_log (
    .clk             (clk),
    .cpr_fsync_valid (cpr_fsync_valid),
    .cpr_fsync_symbol(cpr_fsync_symbol)
);
