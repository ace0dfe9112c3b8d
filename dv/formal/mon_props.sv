// Monitor properties for simulation

module mon_hist_props
  import chd_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input hist_request_t  ctl_mon_hist_request,
    input hist_response_t mon_ctl_hist_response
);

  // Age the outstanding request
  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 1'b0;
    else if (ctl_mon_hist_request.valid) outstanding_q <= 1'b1;
    else if (mon_ctl_hist_response.valid) outstanding_q <= 1'b0;
  end

  // Check the properties
  response_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mon_ctl_hist_response.valid |-> outstanding_q);

  response_within_three :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_mon_hist_request.valid |-> ##[2:3] mon_ctl_hist_response.valid);

  response_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_mon_hist_request.valid |=> !mon_ctl_hist_response.valid);

endmodule

module mon_capture_props #(
    parameter int ProgressBound = 1_000_000
) (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         capture_busy
);

  // Track open bursts
  logic burst_open_q;
  logic [8:0] beats_left_q;
  logic response_owed_q;
  logic [31:0] busy_cycles_q;
  logic [12:0] burst_end;

  assign burst_end = {1'b0, m_axi_awaddr[11:0]} + 13'((9'(m_axi_awlen) + 9'd1) * 16);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
      beats_left_q <= '0;
      response_owed_q <= 1'b0;
      busy_cycles_q <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_open_q <= 1'b1;
        beats_left_q <= 9'(m_axi_awlen) + 9'd1;
      end else if (m_axi_wvalid && m_axi_wready) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (beats_left_q == 9'd1) begin
          burst_open_q <= 1'b0;
          response_owed_q <= 1'b1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) response_owed_q <= 1'b0;
      busy_cycles_q <= capture_busy ? busy_cycles_q + 1 : '0;
    end
  end

  // Check the properties
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready
                   |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready
                   |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast));

  wstrb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> $stable(m_axi_wstrb));

  w_inside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> burst_open_q);

  wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid |-> m_axi_wlast == (beats_left_q == 9'd1));

  no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> burst_end <= 13'd4096);

  one_burst_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> !burst_open_q && !response_owed_q);

  response_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) response_owed_q |-> m_axi_bready);

  capture_ends :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q < ProgressBound);

endmodule

bind chd_mon_hist mon_hist_props u_mon_hist_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_mon_hist_request (ctl_mon_hist_request),
    .mon_ctl_hist_response(mon_ctl_hist_response)
);

bind chd_mon_capture mon_capture_props u_mon_capture_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .capture_busy (capture_busy)
);
