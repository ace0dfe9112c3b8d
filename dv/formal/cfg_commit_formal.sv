// Committed copy proof harness

module cfg_commit_formal
  import chd_pkg::*;
#(
    parameter bit OutDomain = 1'b0,
    localparam int Width = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctl_dp_reset,
    input commit_t               ctl_dp_commit,
    input logic      [Width-1:0] cfg_next,
    input logic                  beat_valid,
    input beat_tag_t             beat_tag
);

  logic [Width-1:0] cfg_active;

  chd_cfg_commit #(
      .Width    (Width),
      .OutDomain(OutDomain)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (cfg_next),
      .beat_valid   (beat_valid),
      .beat_tag     (beat_tag),
      .cfg_active   (cfg_active)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Model the pending commit
  beat_number_t beat_number;
  beat_number_t request_number;
  logic model_pending_q;
  beat_number_t model_beat_q;
  logic model_hit;
  logic model_load;
  logic after_reset_q;

  assign beat_number = OutDomain ? beat_tag.out_beat : beat_tag.in_beat;
  assign request_number = OutDomain ? ctl_dp_commit.out_beat : ctl_dp_commit.in_beat;
  assign model_hit = beat_valid && model_pending_q && beat_number == model_beat_q;
  assign model_load = after_reset_q || ctl_dp_reset || model_hit
      || (ctl_dp_commit.request && ctl_dp_commit.immediate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pending_q <= 1'b0;
      model_beat_q <= '0;
      after_reset_q <= 1'b1;
    end else begin
      after_reset_q <= 1'b0;
      if (ctl_dp_reset) begin
        model_pending_q <= 1'b0;
      end else if (ctl_dp_commit.request) begin
        model_pending_q <= !ctl_dp_commit.immediate;
        model_beat_q <= request_number;
      end else if (model_hit) begin
        model_pending_q <= 1'b0;
      end
    end
  end

  // Record the expected copy
  logic [Width-1:0] expected_q;
  logic expected_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      expected_valid_q <= 1'b0;
    end else begin
      expected_valid_q <= 1'b1;
      expected_q <= model_load ? cfg_next : cfg_active;
    end
  end

  // Check the properties
  always_comb begin
    if (started && rst_n && expected_valid_q) begin
      change_only_on_cause: assert (cfg_active == expected_q);
      pending_matches: assert (dut.pending_q == model_pending_q);
      pending_beat_matches: assert (!model_pending_q || dut.pending_beat_q == model_beat_q);
    end
  end

endmodule
