// Register slave proof harness

module ctl_axil_formal
  import chd_pkg::*;
  import chd_ctl_pkg::*;
#(
    parameter int ResponseWindow = 40
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rready,
    input logic        reg_write_error,
    input logic        reg_read_error,
    input logic        hist_answer,
    input logic [15:0] hist_count
);

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic reg_write_valid;
  logic [15:2] reg_write_address;
  logic [31:0] reg_write_data;
  logic [3:0] reg_write_strobe;
  logic [15:2] reg_read_address;
  logic [31:0] reg_read_data;
  hist_request_t ctl_mon_hist_request;
  hist_response_t mon_ctl_hist_response;

  // Echo the address as read data, so a response shows which read it answers.
  assign reg_read_data = {18'd0, reg_read_address};

  chd_ctl_axil dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .reg_write_valid      (reg_write_valid),
      .reg_write_address    (reg_write_address),
      .reg_write_data       (reg_write_data),
      .reg_write_strobe     (reg_write_strobe),
      .reg_write_error      (reg_write_error),
      .reg_read_address     (reg_read_address),
      .reg_read_data        (reg_read_data),
      .reg_read_error       (reg_read_error),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(mon_ctl_hist_response)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Constrain the histogram answers
  logic hist_owed_q;
  logic [6:0] hist_age_q;

  assign mon_ctl_hist_response = '{valid: hist_answer, count: hist_count};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_owed_q <= 1'b0;
      hist_age_q <= '0;
    end else if (ctl_mon_hist_request.valid) begin
      hist_owed_q <= 1'b1;
      hist_age_q <= 7'd1;
    end else begin
      if (hist_answer) hist_owed_q <= 1'b0;
      if (hist_owed_q && hist_age_q != '1) hist_age_q <= hist_age_q + 1'b1;
    end
  end

  always_comb begin
    assume (!hist_answer || (hist_owed_q && hist_age_q <= 7'(ResponseWindow)));
  end

  // Hold master valid until ready
  logic aw_held_q;
  logic w_held_q;
  logic ar_held_q;
  logic [15:0] awaddr_q;
  logic [31:0] wdata_q;
  logic [3:0] wstrb_q;
  logic [15:0] araddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      aw_held_q <= s_axil_awvalid && !s_axil_awready;
      w_held_q <= s_axil_wvalid && !s_axil_wready;
      ar_held_q <= s_axil_arvalid && !s_axil_arready;
    end
  end

  always_ff @(posedge clk) begin
    awaddr_q <= s_axil_awaddr;
    wdata_q <= s_axil_wdata;
    wstrb_q <= s_axil_wstrb;
    araddr_q <= s_axil_araddr;
  end

  always_comb begin
    if (aw_held_q) assume (s_axil_awvalid && s_axil_awaddr == awaddr_q);
    if (w_held_q) assume (s_axil_wvalid && s_axil_wdata == wdata_q && s_axil_wstrb == wstrb_q);
    if (ar_held_q) assume (s_axil_arvalid && s_axil_araddr == araddr_q);
  end

  // Count outstanding requests
  function automatic logic in_window(input logic [15:0] address);
    return address[15:12] == 4'h1 || address[15:12] == 4'h2;
  endfunction

  logic [1:0] aw_count_q;
  logic [1:0] w_count_q;
  logic [1:0] ar_count_q;
  logic [1:0] writes_done_q;
  logic [15:0] aw_last_q;
  logic [31:0] w_last_q;
  logic [15:0] ar_last_q;
  logic [15:0] r_address_q;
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
    end else begin
      aw_count_q <= aw_count_q + 2'(aw_handshake) - 2'(b_handshake);
      w_count_q <= w_count_q + 2'(w_handshake) - 2'(b_handshake);
      ar_count_q <= ar_count_q + 2'(ar_handshake) - 2'(r_handshake);
      writes_done_q <= writes_done_q + 2'(dut.write_done) - 2'(b_handshake);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_handshake) aw_last_q <= s_axil_awaddr;
    if (w_handshake) w_last_q <= s_axil_wdata;
    if (ar_handshake) ar_last_q <= s_axil_araddr;
    if (dut.read_done) r_address_q <= ar_last_q;
  end

  // Count histogram wait cycles
  logic [6:0] wait_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles_q <= '0;
    else if (dut.hist_state_q == 2'd1) wait_cycles_q <= wait_cycles_q + 1'b1;
    else wait_cycles_q <= '0;
  end

  // Tie the counts to the slots. The proof is not inductive without it.
  always_comb begin
    if (started && rst_n) begin
      aw_slots: assert (aw_count_q == 2'(dut.aw_full_q) + 2'(dut.b_valid_q));
      w_slots: assert (w_count_q == 2'(dut.w_full_q) + 2'(dut.b_valid_q));
      ar_slots: assert (ar_count_q == 2'(dut.ar_full_q) + 2'(dut.r_valid_q));
      aw_slot_content: assert (!dut.aw_full_q || dut.aw_address_q == aw_last_q[15:2]);
      w_slot_content: assert (!dut.w_full_q || dut.w_data_q == w_last_q);
      ar_slot_content: assert (!dut.ar_full_q || dut.ar_address_q == ar_last_q[15:2]);
      hist_write_holds_slots: assert (!(dut.hist_owner_write_q && (dut.hist_state_q == 2'd1
          || dut.hist_state_q == 2'd2)) || (dut.aw_full_q && dut.w_full_q && dut.write_hist));
      hist_read_holds_slot: assert (!(!dut.hist_owner_write_q && (dut.hist_state_q == 2'd1
          || dut.hist_state_q == 2'd2)) || (dut.ar_full_q && dut.read_hist));
      hist_wait_timer: assert (dut.hist_state_q != 2'd1 || wait_cycles_q == 7'(dut.hist_timer_q));
    end
  end

  // Check the properties
  always_comb begin
    if (!rst_n) begin
      ready_low_in_reset: assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
    end
    if (started && rst_n) begin
      write_response_needs_request: assert (!s_axil_bvalid
          || (aw_count_q != '0 && w_count_q != '0));
      one_response_per_write: assert (writes_done_q == 2'(s_axil_bvalid));
      read_response_needs_request: assert (!s_axil_rvalid || ar_count_q != '0);
      read_data_in_order: assert (!s_axil_rvalid || in_window(r_address_q)
          || s_axil_rdata == {18'd0, r_address_q[15:2]});
      write_data_in_order: assert (!reg_write_valid || (reg_write_address == aw_last_q[15:2]
          && reg_write_data == w_last_q));
      hist_timeout_bound: assert (wait_cycles_q <= 7'(HistTimeoutCycles));
      hist_request_only_when_clear: assert (!ctl_mon_hist_request.valid || !hist_owed_q
          || hist_age_q > 7'(ResponseWindow));
    end
  end

endmodule
