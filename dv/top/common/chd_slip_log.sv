// Timing slip log

module chd_slip_log
  import chd_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  ctl_dp_reset,
    input logic  cdc_tr_valid,
    input slip_t cdc_tr_window
);

  longint blocks;
  longint unsigned cycle = 0;
  int file;
  string data_dir;

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) data_dir = ".";
    file = $fopen({data_dir, "/slips.txt"}, "w");
    if (file == 0) $fatal(1, "slip log: cannot open %s/slips.txt", data_dir);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Log every slipped block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks <= 0;
    end else if (ctl_dp_reset) begin
      blocks <= 0;
    end else if (cdc_tr_valid) begin
      if (cdc_tr_window != SlipNone) begin
        $fwrite(file, "%0d %0d %0d\n", blocks, cdc_tr_window == SlipAdvance ? 1 : -1, cycle);
        $fflush(file);
      end
      blocks <= blocks + 1;
    end
  end

endmodule

bind chd_tr chd_slip_log u_chd_slip_log (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_dp_reset (ctl_dp_reset),
    .cdc_tr_valid (cdc_tr_valid),
    .cdc_tr_window(cdc_tr_window)
);
