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

  // Check edge before each block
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

  // Check quiet in soft reset
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_dp_reset |-> !cdc_tr_valid && !cdc_tr_edge_valid)
  else $error("chd_cdc: output during soft reset");

  // Check setting changes after regeneration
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
    input logic                              clk,
    input logic                              rst_n,
    input logic                              clear,
    input logic signed [ShiftBits-1:0]       centre,
    input logic        [   Points-1:0][11:0] magnitude
);

  logic [Points-1:0][11:0] centred;

  for (genvar bin = 0; bin < Points; bin++) begin : g_centred
    assign centred[bin] = cdc_bin_magnitude(Points, bin);
  end

  // Count the cycles the centre has been zero
  int zero_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_cycles_q <= 0;
    end else if (clear || centre != '0) begin
      zero_cycles_q <= 0;
    end else if (zero_cycles_q < ShiftBits + 2) begin
      zero_cycles_q <= zero_cycles_q + 1;
    end
  end

  // Check centred table at zero
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      zero_cycles_q == ShiftBits + 2 |-> magnitude == centred)
  else $error("chd_cdc: magnitude not centred at a zero centre");

endmodule

bind chd_cdc_centre chd_cdc_centre_chk #(
    .Points(Points)
) u_chd_cdc_centre_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .centre   (centre),
    .magnitude(magnitude)
);

// Centre search checker
module chd_cdc_search_chk
  import chd_pkg::*;
#(
    parameter  int Points     = 64,
    localparam int CentreBits = $clog2(Points) - 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         centre_enable,
    input logic                         search,
    input logic                         track,
    input logic                         done,
    input logic signed [CentreBits-1:0] centre
);

  logic search_q;
  logic restarted_q;
  logic signed [CentreBits-1:0] centre_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_q    <= 1'b0;
      restarted_q <= 1'b0;
      centre_q    <= '0;
    end else begin
      search_q    <= search;
      restarted_q <= search && !search_q;
      centre_q    <= centre;
    end
  end

  // One bin per step, apart from the restart's jump to bin zero, which is checked below
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      search && search_q && !restarted_q && centre_enable
      |-> (int'(centre) - int'(centre_q)) inside {-1, 0, 1})
  else $error("chd_cdc: search moved the centre by more than one bin");

  // The centre holds unless a search or the handover moves it
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !search && !search_q && !track && centre_enable |-> centre == centre_q)
  else $error("chd_cdc: centre moved with neither search nor handover");

  // Without centring the centre is zero
  assert property (@(posedge clk) disable iff (!rst_n || clear) !centre_enable |=> centre == '0)
  else $error("chd_cdc: centre off zero with centring disabled");

  // A new search starts from bin zero, not stopped
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      search && !search_q && centre_enable |=> centre == '0 && !done)
  else $error("chd_cdc: search did not restart from bin zero");

endmodule

bind chd_cdc_search chd_cdc_search_chk #(
    .Points(Points)
) u_chd_cdc_search_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .centre_enable(centre_enable),
    .search       (search),
    .track        (track),
    .done         (done),
    .centre       (centre)
);
