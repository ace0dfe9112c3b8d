// chd_foe invariant checker

module chd_foe_chk
  import chd_pkg::*;
#(
    parameter int Latency = 19
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input logic fine_enable,
    input logic loop_reset,
    input logic mimo_foe_valid,
    input beat_tag_t mimo_foe_tag,
    input logic cpr_foe_valid,
    input logic coarse_valid,
    input freq_t foe_cdc_freq,
    input freq_t nco_applied,
    input logic foe_cpr_valid,
    input beat_tag_t foe_cpr_tag
);

  // Read the reset through a net of its own. Lint takes rst_n in a disable iff as a
  // synchronous use beside its asynchronous use in the unit (SYNCASYNCNET).
  logic in_reset;

  assign in_reset = !rst_n;

  logic [Latency-1:0] expect_valid_q;
  beat_tag_t expect_tag_q[Latency];
  logic flushing;

  assign flushing = ctl_dp_reset;

  // Track beats for Latency cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else if (flushing) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[Latency-2:0], mimo_foe_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_tag_q[0] <= mimo_foe_tag;
    for (int i = 1; i < Latency; i++) expect_tag_q[i] <= expect_tag_q[i-1];
  end

  // Check latency and tags
  a_valid_latency :
  assert property (@(posedge clk) disable iff (in_reset)
                   foe_cpr_valid == (expect_valid_q[Latency-1] && !ctl_dp_reset));

  a_tag_order :
  assert property (@(posedge clk) disable iff (in_reset)
                   foe_cpr_valid |-> foe_cpr_tag == expect_tag_q[Latency-1]);

  // Check quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (in_reset) ctl_dp_reset |-> !foe_cpr_valid);

  // Check the loop delay
  a_loop_update :
  assert property (@(posedge clk) disable iff (in_reset)
                   (cpr_foe_valid && fine_enable && !loop_reset
                    && !ctl_dp_reset && !coarse_valid)
                   ##1 (!loop_reset && !ctl_dp_reset && !coarse_valid) [* 3]
                   |-> nco_applied == $past(
      foe_cdc_freq
  ));

  a_loop_reset_clears :
  assert property (@(posedge clk) disable iff (in_reset)
                   (loop_reset || ctl_dp_reset) && !coarse_valid
                   |=> foe_cdc_freq == '0);

endmodule

bind chd_foe chd_foe_chk u_chd_foe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_dp_reset  (ctl_dp_reset),
    .fine_enable   (ctl_foe_ctrl.fine_enable),
    .loop_reset    (ctl_foe_ctrl.loop_reset),
    .mimo_foe_valid(mimo_foe_valid),
    .mimo_foe_tag  (mimo_foe_tag),
    .cpr_foe_valid (cpr_foe_valid),
    .coarse_valid  (coarse_valid),
    .foe_cdc_freq  (foe_cdc_freq),
    .nco_applied   (u_nco.applied_q),
    .foe_cpr_valid (foe_cpr_valid),
    .foe_cpr_tag   (foe_cpr_tag)
);
