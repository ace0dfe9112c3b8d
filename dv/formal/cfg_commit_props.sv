// Committed copy properties for simulation

module cfg_commit_props
  import chd_pkg::*;
#(
    parameter int Width = 1,
    parameter bit OutDomain = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctl_dp_reset,
    input commit_t               ctl_dp_commit,
    input logic      [Width-1:0] cfg_next,
    input logic                  beat_valid,
    input beat_tag_t             beat_tag,
    input logic      [Width-1:0] cfg_active,
    input logic                  pending_q,
    input beat_number_t          pending_beat_q
);

  // Model the pending commit
  beat_number_t beat_number;
  logic model_pending_q;
  beat_number_t model_beat_q;
  logic model_hit;
  logic model_load;
  logic after_reset_q;
  logic [Width-1:0] expected_q;
  logic expected_valid_q;

  assign beat_number = OutDomain ? beat_tag.out_beat : beat_tag.in_beat;
  assign model_hit = beat_valid && model_pending_q && beat_number == model_beat_q;
  assign model_load = after_reset_q || ctl_dp_reset || model_hit
      || (ctl_dp_commit.request && ctl_dp_commit.immediate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pending_q <= 1'b0;
      model_beat_q <= '0;
      after_reset_q <= 1'b1;
      expected_q <= '0;
      expected_valid_q <= 1'b0;
    end else begin
      after_reset_q <= 1'b0;
      if (ctl_dp_reset) begin
        model_pending_q <= 1'b0;
      end else if (ctl_dp_commit.request) begin
        model_pending_q <= !ctl_dp_commit.immediate;
        model_beat_q <= OutDomain ? ctl_dp_commit.out_beat : ctl_dp_commit.in_beat;
      end else if (model_hit) begin
        model_pending_q <= 1'b0;
      end
      expected_valid_q <= 1'b1;
      expected_q <= model_load ? cfg_next : cfg_active;
    end
  end

  // Check the properties
  change_only_on_cause :
  assert property (@(posedge clk) disable iff (!rst_n) expected_valid_q |-> cfg_active == expected_q);

  pending_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q == model_pending_q);

  pending_beat_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   model_pending_q |-> pending_beat_q == model_beat_q);

endmodule

bind chd_cfg_commit cfg_commit_props #(
    .Width    (Width),
    .OutDomain(OutDomain)
) u_cfg_commit_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_dp_reset  (ctl_dp_reset),
    .ctl_dp_commit (ctl_dp_commit),
    .cfg_next      (cfg_next),
    .beat_valid    (beat_valid),
    .beat_tag      (beat_tag),
    .cfg_active    (cfg_active),
    .pending_q     (pending_q),
    .pending_beat_q(pending_beat_q)
);
