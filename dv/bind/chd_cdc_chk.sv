// Dispersion compensator checker

module chd_cdc_chk
  import chd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input logic fe_cdc_valid,
    input logic cdc_tr_valid,
    input logic cdc_tr_edge_valid,
    input slip_t cdc_tr_window,
    input cdc_status_t cdc_ctl_status
);

  // One band edge per output block, and the edge comes first
  int pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 0;
    end else if (ctl_dp_reset) begin
      pending_q <= 0;
    end else begin
      pending_q <= pending_q + int'(cdc_tr_edge_valid) - int'(cdc_tr_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) cdc_tr_valid |-> pending_q > 0)
  else $error("chd_cdc: output block without a band edge before it");

  assert property (@(posedge clk) disable iff (!rst_n)
      cdc_tr_valid |-> cdc_tr_window inside {SlipNone, SlipAdvance, SlipRetard})
  else $error("chd_cdc: invalid window");

  // No output while the soft reset is high
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_dp_reset |-> !cdc_tr_valid && !cdc_tr_edge_valid)
  else $error("chd_cdc: output during soft reset");

  // The active setting changes only when a regeneration ends
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset) $changed(
      cdc_ctl_status.cd_active
  ) |-> $past(
      cdc_ctl_status.coef_busy || ctl_dp_reset
  ))
  else $error("chd_cdc: cd_active changed without a regeneration");

endmodule

bind chd_cdc chd_cdc_chk u_chd_cdc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_dp_reset     (ctl_dp_reset),
    .fe_cdc_valid     (fe_cdc_valid),
    .cdc_tr_valid     (cdc_tr_valid),
    .cdc_tr_edge_valid(cdc_tr_edge_valid),
    .cdc_tr_window    (cdc_tr_window),
    .cdc_ctl_status   (cdc_ctl_status)
);

// Band-centring checker
module chd_cdc_centre_chk
  import chd_pkg::*;
  import chd_cdc_table_pkg::*;
#(
    parameter  int Points    = 64,
    localparam int ShiftBits = $clog2(Points) - 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input freq_t                    freq_c1,
    input logic  [Points-1:0][11:0] magnitude
);

  logic [Points-1:0][11:0] centred;

  for (genvar bin = 0; bin < Points; bin++) begin : g_centred
    assign centred[bin] = cdc_bin_magnitude(Points, bin);
  end

  // Count the cycles the sampled frequency has been zero
  int zero_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_cycles_q <= 0;
    end else if (clear || freq_c1 != '0) begin
      zero_cycles_q <= 0;
    end else if (zero_cycles_q < ShiftBits + 3) begin
      zero_cycles_q <= zero_cycles_q + 1;
    end
  end

  // A zero frequency leaves the centred table once it has passed the shifter
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      zero_cycles_q == ShiftBits + 3 |-> magnitude == centred)
  else $error("chd_cdc: magnitude not centred at zero frequency");

endmodule

bind chd_cdc_centre chd_cdc_centre_chk #(
    .Points(Points)
) u_chd_cdc_centre_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .freq_c1  (freq_c1),
    .magnitude(magnitude)
);
