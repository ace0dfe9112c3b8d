// Control unit checker

module chd_ctl_chk
  import chd_pkg::*;
  import chd_ctl_pkg::*;
  import chd_ctl_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic        irq,
    input irq_vector_t irq_status,
    input irq_vector_t irq_enable,

    input tr_ctrl_t  ctl_tr_ctrl,
    input foe_ctrl_t ctl_foe_ctrl,

    input logic                aw_full,
    input logic [        15:2] aw_address,
    input logic [RegCount-1:0] write_select,
    input logic                ar_full,
    input logic [        15:2] ar_address,
    input logic [RegCount-1:0] read_select
);

  // Decode register selects
  function automatic logic [RegCount-1:0] select_of(input logic [15:2] address);
    logic [RegCount-1:0] select;
    for (int index = 0; index < RegCount; index++) begin
      select[index] = (address == RegAddresses[index][15:2]);
    end
    select[SelFeSkewTap] = (address >= AddrFeSkewTap[15:2])
        && (address <= AddrFeSkewTap[15:2] + 14'd31);
    return select;
  endfunction

  // Count unanswered requests
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + 32'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + 32'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + 32'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + 32'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Ready low in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  // Check handshake holds
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // One response per request
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> (b_count < aw_count) && (b_count < w_count));
  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> (r_count < ar_count));
  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});

  // Check slot depth
  a_write_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_count - b_count <= 2) && (w_count - b_count <= 2));
  a_read_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 2);

  // Check registered selects
  a_write_select :
  assert property (@(posedge clk) disable iff (!rst_n) aw_full |-> write_select == select_of(
      aw_address
  ));
  a_read_select :
  assert property (@(posedge clk) disable iff (!rst_n) ar_full |-> read_select == select_of(
      ar_address
  ));

  // Check the interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));
  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // Check one-cycle load pulses
  a_coarse_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_foe_ctrl.coarse_load |=> !ctl_foe_ctrl.coarse_load);
  a_preload_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_tr_ctrl.rate_preload |=> !ctl_tr_ctrl.rate_preload);

  // Check preload ordering
  a_preload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_tr_ctrl.rate_preload |-> !ctl_tr_ctrl.loop_enable && !ctl_tr_ctrl.loop_reset);
  a_enable_after_preload :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctl_tr_ctrl.loop_enable
  ) |-> $past(
      ctl_tr_ctrl.rate_preload
  ));

endmodule

bind chd_ctl chd_ctl_chk u_chd_ctl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq           (irq),
    .irq_status    (irq_status),
    .irq_enable    (live_set.irq_enable),
    .ctl_tr_ctrl   (ctl_tr_ctrl),
    .ctl_foe_ctrl  (ctl_foe_ctrl),
    .aw_full       (u_axil.aw_full_q),
    .aw_address    (u_axil.aw_address_q),
    .write_select  (u_regfile.write_select_q),
    .ar_full       (u_axil.ar_full_q),
    .ar_address    (u_axil.ar_address_q),
    .read_select   (u_regfile.read_select_q)
);
