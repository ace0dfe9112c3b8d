// Front end

module chd_fe
  import chd_pkg::*;
  import chd_fe_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input commit_t ctl_dp_commit,
    input fe_cfg_t ctl_fe_cfg,
    input fe_ctrl_t ctl_fe_ctrl,

    input logic adc_fe_valid,
    input adc_sample_t [Lanes-1:0][Samples-1:0] adc_fe_sample,

    output logic                               fe_cdc_valid,
    output sample_t    [Pols-1:0][Samples-1:0] fe_cdc_sample,
    output beat_tag_t                          fe_cdc_tag,
    output fe_status_t                         fe_ctl_status,
    output beat_number_t                       fe_ctl_in_beat
);

  localparam int SamplesLog2 = $clog2(Samples);
  localparam int Stages = 12;
  localparam int PowerWidth = 2 * AdcWidth + SamplesLog2 + 2;

  // Take the committed settings
  fe_cfg_t cfg;
  beat_number_t in_beat_q;

  chd_cfg_commit #(
      .Width    ($bits(fe_cfg_t)),
      .OutDomain(1'b0)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_fe_cfg),
      .beat_valid   (adc_fe_valid),
      .beat_tag     ('{in_beat: in_beat_q, out_beat: '0}),
      .cfg_active   (cfg)
  );

  // Take and number the beat
  logic accept;
  adc_sample_t [Lanes-1:0][Samples-1:0] sample_s1;

  assign accept = adc_fe_valid && !ctl_dp_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q <= '0;
    end else if (ctl_dp_reset) begin
      in_beat_q <= '0;
    end else if (accept) begin
      in_beat_q <= in_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      sample_s1 <= adc_fe_sample;
    end
  end

  // Track stage valid bits
  logic [Stages:1] valid_q;
  logic [Stages:0] valid;

  assign valid = {valid_q, accept};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_reset) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid[Stages-1:0];
    end
  end

  // Delay tag, clip and enable
  beat_number_t tag_q[Stages+1];
  logic [Stages:2] clip_q;
  logic [Stages:2] gsop_q;
  logic [Lanes-1:0] lane_clip_s1;
  logic clip_s1;

  assign tag_q[0] = in_beat_q;
  assign clip_s1  = |lane_clip_s1;

  for (genvar stage = 1; stage <= Stages; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (valid[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[1]) begin
      clip_q[2] <= clip_s1;
      gsop_q[2] <= cfg.gsop_enable;
    end
    for (int stage = 3; stage <= Stages; stage++) begin
      if (valid[stage-1]) begin
        clip_q[stage] <= clip_q[stage-1];
        gsop_q[stage] <= gsop_q[stage-1];
      end
    end
  end

  // Correct each lane
  fe_data_t [Lanes-1:0][Samples-1:0] filter_s9;
  counter_t [Lanes-1:0] clip_total;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    chd_fe_lane #(
        .Samples(Samples)
    ) u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (ctl_dp_reset),
        .counter_clear   (ctl_fe_ctrl.counter_clear),
        .valid_s1        (valid[1]),
        .sample_s1       (sample_s1[lane]),
        .clip_s1         (clip_s1),
        .dc_enable_s1    (cfg.dc_enable),
        .dc_leak_shift_s1(cfg.dc_leak_shift),
        .gain_s1         (cfg.gain[lane]),
        .skew_tap_s1     (cfg.skew_tap[lane]),
        .valid_stage     (valid[8:2]),
        .rail_s1         (lane_clip_s1[lane]),
        .filter_s9       (filter_s9[lane]),
        .clip_total      (clip_total[lane])
    );
  end

  // Orthogonalize each polarization
  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    chd_fe_gsop #(
        .Samples(Samples)
    ) u_gsop (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (ctl_dp_reset),
        .valid_s8 (valid[8]),
        .enable_s8(gsop_q[8]),
        .valid_s9 (valid[9]),
        .valid_s10(valid[10]),
        .valid_s11(valid[11]),
        .in_i_s9  (filter_s9[2*pol]),
        .in_q_s9  (filter_s9[2*pol+1]),
        .clip_s11 (clip_q[11]),
        .out_s12  (fe_cdc_sample[pol])
    );
  end

  assign fe_ctl_in_beat = in_beat_q;

  assign fe_cdc_valid = valid[Stages] && !ctl_dp_reset;
  assign fe_cdc_tag   = '{in_beat: tag_q[Stages], out_beat: '0};

  // Measure the beat power
  logic signed [Lanes*Samples-1:0][PowerWidth-1:0] square_s2;
  logic power_valid;
  logic signed [PowerWidth-1:0] power_sum;
  // The mean square of 8-bit samples needs only 23 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PowerWidth+7:0] power_scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (valid[1]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int n = 0; n < Samples; n++) begin
          square_s2[lane*Samples+n] <= PowerWidth'(sample_s1[lane][n]) * PowerWidth'(sample_s1[lane][n]);
        end
      end
    end
  end

  // Unused tree outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fe_sum_tree #(
      .Count    (Lanes * Samples),
      .Width    (PowerWidth),
      .SideWidth(1)
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_reset),
      .in_valid (valid[2]),
      .in_value (square_s2),
      .in_side  (1'b0),
      .out_valid(power_valid),
      .out_sum  (power_sum),
      .out_side ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign power_scaled = {power_sum, 8'd0} >> (SamplesLog2 + 2);

  // Hold zero until first beat
  logic power_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_seen_q <= 1'b0;
    end else if (ctl_dp_reset) begin
      power_seen_q <= 1'b0;
    end else if (power_valid) begin
      power_seen_q <= 1'b1;
    end
  end

  always_comb begin
    fe_ctl_status = '0;
    fe_ctl_status.clip_count = clip_total;
    fe_ctl_status.power = power_valid || power_seen_q ? power_scaled[23:0] : '0;
    fe_ctl_status.power_valid = power_valid && !ctl_dp_reset;
  end

endmodule
