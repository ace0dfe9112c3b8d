// Dispersion compensator

module chd_cdc
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int BandBins = 3 * SymbolsPerBeat / 8
) (
    input logic      clk,
    input logic      rst_n,
    input logic      ctl_dp_reset,
    input commit_t   ctl_dp_commit,
    input cdc_cfg_t  ctl_cdc_cfg,
    input cdc_ctrl_t ctl_cdc_ctrl,

    input logic                              fe_cdc_valid,
    input sample_t   [Pols-1:0][Samples-1:0] fe_cdc_sample,
    input beat_tag_t                         fe_cdc_tag,

    input logic  tr_cdc_valid,
    input tau_t  tr_cdc_tau,
    input slip_t tr_cdc_slip,
    input freq_t foe_cdc_freq,

    output logic                                 cdc_tr_valid,
    output sample_t     [Pols-1:0][   Samples:0] cdc_tr_sample,
    output slip_t                                cdc_tr_window,
    output beat_tag_t                            cdc_tr_tag,
    output logic                                 cdc_tr_edge_valid,
    output spectrum_t   [Pols-1:0][BandBins-1:0] cdc_tr_edge_low,
    output spectrum_t   [Pols-1:0][BandBins-1:0] cdc_tr_edge_high,
    output cdc_status_t                          cdc_ctl_status
);

  localparam int Points = 2 * Samples;
  localparam int PointsLog2 = $clog2(Points);
  localparam int Entries = Points / 2 + 1;
  localparam int Width = SpectrumWidth;
  localparam int TagWidth = $bits(beat_tag_t);
  localparam int EdgeStart = Points / 4 - BandBins / 2;
  localparam logic [31:0] ForwardSchedule = 32'h5555_5555;
  localparam logic [31:0] InverseSchedule = 32'hAAAA_AAAA;

  // Take the committed settings
  cdc_cfg_t cfg;

  chd_cfg_commit #(
      .Width    ($bits(cdc_cfg_t)),
      .OutDomain(1'b0)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_cdc_cfg),
      .beat_valid   (fe_cdc_valid),
      .beat_tag     (fe_cdc_tag),
      .cfg_active   (cfg)
  );

  // Form the overlap block
  logic accept;
  sample_t [Pols-1:0][Samples-1:0] previous_q;
  logic valid_s1;
  beat_tag_t tag_s1;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] block_re_s1;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] block_im_s1;

  assign accept = fe_cdc_valid && !ctl_dp_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pol = 0; pol < Pols; pol++) begin
        previous_q[pol] <= '0;
      end
      valid_s1 <= 1'b0;
    end else if (ctl_dp_reset) begin
      for (int pol = 0; pol < Pols; pol++) begin
        previous_q[pol] <= '0;
      end
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept;
      if (accept) begin
        previous_q <= fe_cdc_sample;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      tag_s1 <= fe_cdc_tag;
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n < Samples; n++) begin
          block_re_s1[pol][n] <= Width'($signed(previous_q[pol][n].re)) <<< 3;
          block_im_s1[pol][n] <= Width'($signed(previous_q[pol][n].im)) <<< 3;
          block_re_s1[pol][Samples+n] <= Width'($signed(fe_cdc_sample[pol][n].re)) <<< 3;
          block_im_s1[pol][Samples+n] <= Width'($signed(fe_cdc_sample[pol][n].im)) <<< 3;
        end
      end
    end
  end

  // Transform forward
  logic [Pols-1:0] forward_valid;
  beat_tag_t [Pols-1:0] forward_tag;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] forward_re;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] forward_im;
  logic [3:0][PointsLog2-1:0] saturation;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_forward
    chd_fft #(
        .Points       (Points),
        .Inverse      (1'b0),
        .Width        (Width),
        .ScaleSchedule(ForwardSchedule),
        .TagWidth     (TagWidth)
    ) u_fft (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (ctl_dp_reset),
        .in_valid (valid_s1),
        .in_tag   (tag_s1),
        .in_re    (block_re_s1[pol]),
        .in_im    (block_im_s1[pol]),
        .out_valid(forward_valid[pol]),
        .out_tag  (forward_tag[pol]),
        .out_re   (forward_re[pol]),
        .out_im   (forward_im[pol]),
        .sat_clear(ctl_dp_reset),
        .sat_flag (saturation[pol])
    );
  end

  // Latch timing delay
  logic valid_h0;
  tau_t tau_q;

  assign valid_h0 = forward_valid[PolX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q <= '0;
    end else if (ctl_dp_reset) begin
      tau_q <= '0;
    end else if (tr_cdc_valid) begin
      tau_q <= tr_cdc_tau;
    end
  end

  // Branch the delay to the bins
  localparam int TauBranchBins = 16;
  localparam int TauBranches = Points / TauBranchBins;
  tau_t [TauBranches-1:0] tau_branch;

  for (genvar branch = 0; branch < TauBranches; branch++) begin : g_tau_branch
    chd_cdc_branch #(
        .Width(TauWidth)
    ) u_branch (
        .clk (clk),
        .root(tau_q),
        .leaf(tau_branch[branch])
    );
  end

  // Hold the slip back as long as the delay tree
  logic  [1:0] slip_valid_q;
  slip_t [1:0] slip_q;
  slip_t       slip_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_valid_q   <= '0;
      slip_q         <= {SlipNone, SlipNone};
      slip_pending_q <= SlipNone;
    end else if (ctl_dp_reset) begin
      slip_valid_q   <= '0;
      slip_q         <= {SlipNone, SlipNone};
      slip_pending_q <= SlipNone;
    end else begin
      slip_valid_q <= {slip_valid_q[0], tr_cdc_valid && tr_cdc_slip != SlipNone};
      slip_q       <= {slip_q[0], tr_cdc_slip};
      if (slip_valid_q[1]) begin
        slip_pending_q <= slip_q[1];
      end else if (valid_h0) begin
        slip_pending_q <= SlipNone;
      end
    end
  end

  // Track response stage valids
  logic [7:1] valid_h_q;
  logic [7:0] valid_h;

  assign valid_h = {valid_h_q, valid_h0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_h_q <= '0;
    end else if (ctl_dp_reset) begin
      valid_h_q <= '0;
    end else begin
      valid_h_q <= valid_h[6:0];
    end
  end

  // Carry tag and slip
  logic [TagWidth+1:0] side_h[8];

  assign side_h[0] = {forward_tag[PolX], slip_pending_q};

  for (genvar stage = 1; stage < 8; stage++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_h[stage-1]) begin
        side_h[stage] <= side_h[stage-1];
      end
    end
  end

  // Generate the coefficients
  logic [Entries-1:0][15:0] coef_phase;
  cd_t cd_active;
  logic coef_busy;

  chd_cdc_coef #(
      .Points(Points)
  ) u_coef (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl_dp_reset),
      .cd_ps_nm       (ctl_cdc_ctrl.cd_ps_nm),
      .wavelength_pm  (cfg.wavelength_pm),
      .sample_rate_mhz(cfg.sample_rate_mhz),
      .coef_phase     (coef_phase),
      .cd_active      (cd_active),
      .coef_busy      (coef_busy)
  );

  // Search and follow band centre
  localparam int CentreBits = PointsLog2 - 3;
  logic signed [CentreBits-1:0] centre;
  logic centre_done;

  chd_cdc_search #(
      .Points(Points)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl_dp_reset),
      .centre_enable(cfg.centre_enable),
      .blocks_log2  (cfg.centre_blocks_log2),
      .search       (ctl_cdc_ctrl.centre_search),
      .track        (ctl_cdc_ctrl.centre_track),
      .beat_valid   (accept),
      .freq         (foe_cdc_freq),
      .block_valid  (valid_h0),
      .block_re     (forward_re),
      .block_im     (forward_im),
      .centre       (centre),
      .done         (centre_done)
  );

  // Centre the matched filter
  logic [Points-1:0][11:0] magnitude;

  chd_cdc_centre #(
      .Points(Points)
  ) u_centre (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_reset),
      .centre   (centre),
      .magnitude(magnitude)
  );

  // Gather the inputs of every bin
  spectrum_t [Points-1:0][Pols-1:0] spectrum_h0;
  logic [Points-1:0][15:0] phase_h1;

  for (genvar bin = 0; bin < Points; bin++) begin : g_bin
    localparam int Index = bin < Points / 2 ? bin : Points - bin;

    for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
      assign spectrum_h0[bin][pol].re = forward_re[pol][bin];
      assign spectrum_h0[bin][pol].im = forward_im[pol][bin];
    end

    assign phase_h1[bin] = coef_phase[Index];
  end

  // Multiply every bin by the response
  localparam int Groups = 4;
  localparam int GroupBins = Points / Groups;
  localparam int GroupBranches = (GroupBins + TauBranchBins - 1) / TauBranchBins;
  spectrum_t [Points-1:0][Pols-1:0] spectrum_h7;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int FirstBin = group * GroupBins;

    chd_cdc_bin_group #(
        .Points    (Points),
        .FirstBin  (FirstBin),
        .Bins      (GroupBins),
        .BranchBins(TauBranchBins)
    ) u_group (
        .clk        (clk),
        .valid_stage(valid_h[6:0]),
        .spectrum_h0(spectrum_h0[FirstBin+:GroupBins]),
        .tau        (tau_branch[FirstBin/TauBranchBins+:GroupBranches]),
        .phase_h1   (phase_h1[FirstBin+:GroupBins]),
        .magnitude  (magnitude[FirstBin+:GroupBins]),
        .spectrum_h7(spectrum_h7[FirstBin+:GroupBins])
    );
  end

  // Pick the band edges
  for (genvar pol = 0; pol < Pols; pol++) begin : g_edge_pol
    for (genvar bin = 0; bin < BandBins; bin++) begin : g_edge
      assign cdc_tr_edge_low[pol][bin]  = spectrum_h7[EdgeStart+bin][pol];
      assign cdc_tr_edge_high[pol][bin] = spectrum_h7[EdgeStart+bin+Points/2][pol];
    end
  end

  assign cdc_tr_edge_valid = valid_h[7] && !ctl_dp_reset;

  // Transform back
  logic [Pols-1:0] inverse_valid;
  logic [Pols-1:0][TagWidth+1:0] inverse_tag;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] inverse_in_re;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] inverse_in_im;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] inverse_re;
  logic signed [Pols-1:0][Points-1:0][Width-1:0] inverse_im;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_inverse
    for (genvar bin = 0; bin < Points; bin++) begin : g_bin_in
      assign inverse_in_re[pol][bin] = spectrum_h7[bin][pol].re;
      assign inverse_in_im[pol][bin] = spectrum_h7[bin][pol].im;
    end

    chd_fft #(
        .Points       (Points),
        .Inverse      (1'b1),
        .Width        (Width),
        .ScaleSchedule(InverseSchedule),
        .TagWidth     (TagWidth + 2)
    ) u_fft (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (ctl_dp_reset),
        .in_valid (valid_h[7]),
        .in_tag   (side_h[7]),
        .in_re    (inverse_in_re[pol]),
        .in_im    (inverse_in_im[pol]),
        .out_valid(inverse_valid[pol]),
        .out_tag  (inverse_tag[pol]),
        .out_re   (inverse_re[pol]),
        .out_im   (inverse_im[pol]),
        .sat_clear(ctl_dp_reset),
        .sat_flag (saturation[2+pol])
    );
  end

  // Select the output window
  slip_t window;
  logic  out_valid_q;

  assign window = slip_t'(inverse_tag[PolX][1:0]);

  function automatic logic signed [SampleWidth-1:0] to_sample(input logic signed [Width-1:0] value);
    logic signed [Width-1:0] rounded;
    rounded = (value + Width'(4)) >>> 3;
    if (rounded > Width'(511)) begin
      return 10'sd511;
    end else if (rounded < -Width'(512)) begin
      return -10'sd512;
    end
    return SampleWidth'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (ctl_dp_reset) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= inverse_valid[PolX];
    end
  end

  always_ff @(posedge clk) begin
    if (inverse_valid[PolX]) begin
      cdc_tr_window <= window;
      cdc_tr_tag    <= beat_tag_t'(inverse_tag[PolX][TagWidth+1:2]);
      for (int pol = 0; pol < Pols; pol++) begin
        for (int n = 0; n <= Samples; n++) begin
          cdc_tr_sample[pol][n] <= '0;
          if (window == SlipAdvance) begin
            cdc_tr_sample[pol][n].re <= to_sample(inverse_re[pol][Samples-1+n]);
            cdc_tr_sample[pol][n].im <= to_sample(inverse_im[pol][Samples-1+n]);
          end else if (n < Samples && window != SlipRetard) begin
            cdc_tr_sample[pol][n].re <= to_sample(inverse_re[pol][Samples+n]);
            cdc_tr_sample[pol][n].im <= to_sample(inverse_im[pol][Samples+n]);
          end else if (n < Samples - 1) begin
            cdc_tr_sample[pol][n].re <= to_sample(inverse_re[pol][Samples+1+n]);
            cdc_tr_sample[pol][n].im <= to_sample(inverse_im[pol][Samples+1+n]);
          end
        end
      end
    end
  end

  assign cdc_tr_valid = out_valid_q && !ctl_dp_reset;

  // Report status
  logic [3:0] saturated;

  for (genvar unit_index = 0; unit_index < 4; unit_index++) begin : g_saturated
    assign saturated[unit_index] = |saturation[unit_index];
  end

  always_comb begin
    cdc_ctl_status = '0;
    cdc_ctl_status.fft_saturated = saturated;
    cdc_ctl_status.coef_busy = coef_busy;
    cdc_ctl_status.cd_active = cd_active;
    cdc_ctl_status.centre = CentreWidth'(centre);
    cdc_ctl_status.centre_done = centre_done;
  end

endmodule
