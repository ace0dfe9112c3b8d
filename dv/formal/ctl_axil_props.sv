// Register slave properties for simulation

module ctl_axil_props
  import chd_pkg::*;
  import chd_ctl_pkg::*;
#(
    parameter int ResponseWindow = 40
) (
    input logic           clk,
    input logic           rst_n,
    input logic           s_axil_awvalid,
    input logic           s_axil_awready,
    input logic    [15:0] s_axil_awaddr,
    input logic           s_axil_wvalid,
    input logic           s_axil_wready,
    input logic    [31:0] s_axil_wdata,
    input logic           s_axil_bvalid,
    input logic           s_axil_bready,
    input logic           s_axil_arvalid,
    input logic           s_axil_arready,
    input logic    [15:0] s_axil_araddr,
    input logic           s_axil_rvalid,
    input logic           s_axil_rready,
    input logic           reg_write_valid,
    input logic    [15:2] reg_write_address,
    input logic    [31:0] reg_write_data,
    input logic           write_done,
    input logic           read_plain_done,
    input logic    [31:0] reg_read_data,
    input logic    [31:0] s_axil_rdata,
    input logic    [ 1:0] hist_state_q,
    input hist_request_t  ctl_mon_hist_request,
    input hist_response_t mon_ctl_hist_response
);

  // Count outstanding requests
  logic [1:0] aw_count_q;
  logic [1:0] w_count_q;
  logic [1:0] ar_count_q;
  logic [1:0] writes_done_q;
  logic [15:0] aw_last_q;
  logic [31:0] w_last_q;
  logic [6:0] wait_cycles_q;
  logic hist_owed_q;
  logic [6:0] hist_age_q;
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic ar_handshake;
  logic r_handshake;

  assign aw_handshake = s_axil_awvalid && s_axil_awready;
  assign w_handshake = s_axil_wvalid && s_axil_wready;
  assign b_handshake = s_axil_bvalid && s_axil_bready;
  assign ar_handshake = s_axil_arvalid && s_axil_arready;
  assign r_handshake = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q <= '0;
      ar_count_q <= '0;
      writes_done_q <= '0;
      wait_cycles_q <= '0;
      hist_owed_q <= 1'b0;
      hist_age_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + 2'(aw_handshake) - 2'(b_handshake);
      w_count_q <= w_count_q + 2'(w_handshake) - 2'(b_handshake);
      ar_count_q <= ar_count_q + 2'(ar_handshake) - 2'(r_handshake);
      writes_done_q <= writes_done_q + 2'(write_done) - 2'(b_handshake);
      wait_cycles_q <= (hist_state_q == 2'd1) ? wait_cycles_q + 1'b1 : '0;
      if (ctl_mon_hist_request.valid) begin
        hist_owed_q <= 1'b1;
        hist_age_q <= 7'd1;
      end else begin
        if (mon_ctl_hist_response.valid) hist_owed_q <= 1'b0;
        if (hist_owed_q && hist_age_q != '1) hist_age_q <= hist_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_handshake) aw_last_q <= s_axil_awaddr;
    if (w_handshake) w_last_q <= s_axil_wdata;
  end

  // Check the properties
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  write_response_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> aw_count_q != '0 && w_count_q != '0);

  one_response_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) writes_done_q == 2'(s_axil_bvalid));

  read_response_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count_q != '0);

  read_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_plain_done
                   |=> s_axil_rvalid && s_axil_rdata == $past(reg_read_data));

  write_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) reg_write_valid
                   |-> reg_write_address == aw_last_q[15:2] && reg_write_data == w_last_q);

  hist_timeout_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles_q <= 7'(HistTimeoutCycles));

  hist_request_only_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_mon_hist_request.valid |-> !hist_owed_q || hist_age_q > 7'(ResponseWindow));

endmodule

bind chd_ctl_axil ctl_axil_props u_ctl_axil_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .reg_write_valid      (reg_write_valid),
    .reg_write_address    (reg_write_address),
    .reg_write_data       (reg_write_data),
    .write_done           (write_done),
    .read_plain_done      (read_plain_done),
    .reg_read_data        (reg_read_data),
    .s_axil_rdata         (s_axil_rdata),
    .hist_state_q         (hist_state_q),
    .ctl_mon_hist_request (ctl_mon_hist_request),
    .mon_ctl_hist_response(mon_ctl_hist_response)
);
