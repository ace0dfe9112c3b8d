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
