// Monitor netlist reset from X

module tb_mon_reset;
  import chd_pkg::*;

  localparam int SymbolsPerBeat = 16;
  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n;

  logic [$bits(mon_cfg_t)-1:0] ctl_mon_cfg = '0;
  logic [$bits(mon_ctrl_t)-1:0] ctl_mon_ctrl = '0;
  logic [$bits(hist_request_t)-1:0] ctl_mon_hist_request = '0;
  logic [Lanes*Samples*$bits(adc_sample_t)-1:0] adc_mon_sample = '0;
  logic [Pols*Samples*$bits(sample_t)-1:0] fe_mon_sample = '0;
  logic [Pols*Samples*$bits(sample_t)-1:0] tr_mon_sample = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] mimo_mon_symbol = '0;
  logic [Pols*SymbolsPerBeat*$bits(symbol_t)-1:0] cpr_mon_symbol = '0;
  logic [$bits(llr_status_t)-1:0] llr_mon_status = '0;
  logic [$bits(fsync_status_t)-1:0] fsync_mon_status = '0;

  hist_response_t hist_response;
  mon_status_t status;
  logic awvalid, wvalid, wlast, bready;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [127:0] wdata;
  logic [15:0] wstrb;

  chd_mon dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_reset         (1'b0),
      .ctl_mon_cfg          (ctl_mon_cfg),
      .ctl_mon_ctrl         (ctl_mon_ctrl),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(hist_response),
      .adc_mon_valid        (1'b0),
      .adc_mon_sample       (adc_mon_sample),
      .fe_mon_valid         (1'b0),
      .fe_mon_sample        (fe_mon_sample),
      .tr_mon_valid         (1'b0),
      .tr_mon_sample        (tr_mon_sample),
      .mimo_mon_valid       (1'b0),
      .mimo_mon_symbol      (mimo_mon_symbol),
      .cpr_mon_valid        (1'b0),
      .cpr_mon_symbol       (cpr_mon_symbol),
      .llr_mon_status       (llr_mon_status),
      .fsync_mon_status     (fsync_mon_status),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (1'b0),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (1'b0),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_bvalid         (1'b0),
      .m_axi_bready         (bready),
      .m_axi_bid            (4'd0),
      .m_axi_bresp          (2'd0),
      .mon_ctl_status       (status)
  );

  always #1 clk = ~clk;

  // Control outputs that must be known once reset is released
  function automatic logic [40:0] controls();
    return {awvalid, wvalid, wlast, bready, hist_response.valid,
            status.capture_busy, status.capture_done, status.capture_error,
            awid, awlen, awsize, awburst, wstrb};
  endfunction

  int errors = 0;
  int unknown_data_bits;

  initial begin
    rst_n = 1'bx;
    repeat (2) @(negedge clk);
    $display("gate: reset asserted for %0d cycles from an unknown state", ResetCycles);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    $display("gate: reset released, checking control outputs for %0d cycles", CheckCycles);

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls())) begin
        errors++;
        $error("gate: control output unknown %0d cycles after reset: %b", cycle, controls());
      end
    end

    // Data outputs may stay unknown until written, report them only
    unknown_data_bits = 0;
    foreach (wdata[bit_index]) unknown_data_bits += $isunknown(wdata[bit_index]);
    foreach (awaddr[bit_index]) unknown_data_bits += $isunknown(awaddr[bit_index]);
    $display("gate: %0d unknown bits on the write data and address, which carry no control", unknown_data_bits);

    if (errors == 0) $display("gate: PASS, every control output known after reset");
    else $fatal(1, "gate: FAIL, %0d cycles with an unknown control output", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (ResetCycles + CheckCycles + 100) @(posedge clk);
    $fatal(1, "gate: watchdog expired");
  end

endmodule
