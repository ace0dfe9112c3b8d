// Monitor checker

module chd_mon_chk
  import chd_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input hist_request_t  ctl_mon_hist_request,
    input hist_response_t mon_ctl_hist_response,
    input logic           m_axi_awvalid,
    input logic           m_axi_awready,
    input logic [   31:0] m_axi_awaddr,
    input logic [    7:0] m_axi_awlen,
    input logic           m_axi_wvalid,
    input logic           m_axi_wready,
    input logic [  127:0] m_axi_wdata,
    input logic [   15:0] m_axi_wstrb,
    input logic           m_axi_wlast,
    input logic           m_axi_bvalid,
    input logic           m_axi_bready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Address channel holds until accepted
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr)
                   && $stable(m_axi_awlen));

  // Data channel holds until accepted
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
                   && $stable(m_axi_wstrb) && $stable(m_axi_wlast));

  // Check burst size and page
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  assert property (m_axi_awvalid |-> ({20'd0, m_axi_awaddr[11:0]} + (32'(m_axi_awlen) + 1) * 16)
                   <= 32'd4096);
  assert property (m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0);

  // Check histogram answer time
  assert property (ctl_mon_hist_request.valid |-> ##[1:3] mon_ctl_hist_response.valid);

endmodule

bind chd_mon chd_mon_chk u_chd_mon_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_mon_hist_request (ctl_mon_hist_request),
    .mon_ctl_hist_response(mon_ctl_hist_response),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready)
);
