// Monitor testbench ports, instance and checks

  mon_cfg_t cfg;
  mon_ctrl_t ctrl;
  hist_request_t request;
  hist_response_t response;
  logic adc_valid;
  adc_sample_t [Lanes-1:0][S-1:0] adc_sample;
  logic cpr_valid;
  symbol_t [Pols-1:0][P-1:0] cpr_symbol;
  llr_status_t llr_status;
  fsync_status_t fsync_status;
  mon_status_t status;

  logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_awid, m_axi_awcache, m_axi_bid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize, m_axi_awprot;
  logic [1:0] m_axi_awburst, m_axi_bresp;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;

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
      .cpr_mon_valid        (cpr_valid),
      .cpr_mon_symbol       (cpr_symbol),
      .llr_mon_status       (llr_status),
      .fsync_mon_status     (fsync_status),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .mon_ctl_status       (status)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;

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
