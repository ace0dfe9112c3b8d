// Front-end checker

module chd_fe_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input logic adc_fe_valid,
    input logic fe_cdc_valid,
    input beat_tag_t fe_cdc_tag,
    input fe_status_t fe_ctl_status
);

  localparam int Latency = 12;

  // Every beat taken leaves after the fixed latency unless a soft reset intervenes.
  // Sample the reset in the antecedent too, because disable iff sees the reset
  // already released at the edge that releases it, where a beat is not taken.
  property beat_leaves;
    @(posedge clk) disable iff (!rst_n)
    rst_n && adc_fe_valid && !ctl_dp_reset ##1 !ctl_dp_reset [* Latency] |-> fe_cdc_valid;
  endproperty

  assert property (beat_leaves)
  else $error("chd_fe: a beat taken did not leave after %0d cycles", Latency);

  // Check no spurious output
  assert property (@(posedge clk) disable iff (!rst_n) fe_cdc_valid |-> $past(
      adc_fe_valid && !ctl_dp_reset, Latency
  ) && !ctl_dp_reset)
  else $error("chd_fe: output beat without an input beat");

  // Check tags count up
  beat_number_t last_tag_q;
  logic last_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_tag_q   <= '0;
    end else if (ctl_dp_reset) begin
      last_valid_q <= 1'b0;
    end else if (fe_cdc_valid) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= fe_cdc_tag.in_beat;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fe_cdc_valid && last_valid_q && !ctl_dp_reset |-> fe_cdc_tag.in_beat == last_tag_q + 1'b1)
  else $error("chd_fe: output tag skipped");

  assert property (@(posedge clk) disable iff (!rst_n) fe_cdc_valid |-> fe_cdc_tag.out_beat == '0)
  else $error("chd_fe: out_beat not zero");

endmodule

bind chd_fe chd_fe_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_fe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_dp_reset (ctl_dp_reset),
    .adc_fe_valid (adc_fe_valid),
    .fe_cdc_valid (fe_cdc_valid),
    .fe_cdc_tag   (fe_cdc_tag),
    .fe_ctl_status(fe_ctl_status)
);

// Orthogonalizer state checker
module chd_fe_gsop_chk (
    input logic               clk,
    input logic               rst_n,
    input logic signed [21:0] a_q,
    input logic signed [21:0] b_q
);

  typedef logic signed [22:0] change_t;

  localparam logic signed [21:0] Quarter = 22'sd262144;
  localparam logic signed [21:0] One = 22'sd1048576;
  localparam change_t StepLimit = 23'sd65536;

  // Hold the states of the last cycle
  logic signed [21:0] a_last_q;
  logic signed [21:0] b_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_last_q <= One;
      b_last_q <= '0;
    end else begin
      a_last_q <= a_q;
      b_last_q <= b_q;
    end
  end

  change_t a_change;
  change_t b_change;

  assign a_change = change_t'(a_q) - change_t'(a_last_q);
  assign b_change = change_t'(b_q) - change_t'(b_last_q);

  // Check a stays on its positive side
  assert property (@(posedge clk) disable iff (!rst_n) a_q >= Quarter)
  else $error("chd_fe: coefficient a %0d below a quarter", a_q);

  // Check each update stays within the step limit, unless the states return to reset
  assert property (@(posedge clk) disable iff (!rst_n)
      (a_q == One && b_q == '0) || (a_change <= StepLimit && a_change >= -StepLimit
      && b_change <= StepLimit && b_change >= -StepLimit))
  else $error("chd_fe: coefficient step past the limit (a by %0d, b by %0d)", a_change, b_change);

endmodule

bind chd_fe_gsop chd_fe_gsop_chk u_chd_fe_gsop_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .a_q  (a_q),
    .b_q  (b_q)
);
