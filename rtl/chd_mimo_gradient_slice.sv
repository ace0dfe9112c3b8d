// Gradient products for one symbol

module chd_mimo_gradient_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                                                      clk,
    input  logic                                                                      enable,
    input  logic [   Pols-1:0][   ErrorWidth-1:0]                                     error_re,
    input  logic [   Pols-1:0][   ErrorWidth-1:0]                                     error_im,
    input  logic [   Pols-1:0][ErrorSumWidth-1:0]                                     error_sum,
    input  logic [   Pols-1:0][         Pols-1:0][             Taps-1:0][XgWidth-1:0] sample_re,
    input  logic [   Pols-1:0][         Pols-1:0][             Taps-1:0][  XgWidth:0] sample_nsum,
    input  logic [   Pols-1:0][         Pols-1:0][             Taps-1:0][  XgWidth:0] sample_diff,
    output logic [Filters-1:0][         Taps-1:0][GradientTermWidth-1:0]              k1,
    output logic [Filters-1:0][         Taps-1:0][GradientTermWidth-1:0]              k2,
    output logic [Filters-1:0][         Taps-1:0][GradientTermWidth-1:0]              k3
);

  logic signed [GradientTermWidth-1:0] k1_d[Filters][Taps];
  logic signed [GradientTermWidth-1:0] k2_d[Filters][Taps];
  logic signed [GradientTermWidth-1:0] k3_d[Filters][Taps];

  // Form e times conj(xg)
  always_comb begin
    for (int out_pol = 0; out_pol < Pols; out_pol++) begin
      for (int in_pol = 0; in_pol < Pols; in_pol++) begin
        for (int index = 0; index < Taps; index++) begin
          k1_d[2*out_pol+in_pol][index] = $signed(sample_re[out_pol][in_pol][index]) *
              $signed(error_sum[out_pol]);
          k2_d[2*out_pol+in_pol][index] = $signed(error_re[out_pol]) *
              $signed(sample_nsum[out_pol][in_pol][index]);
          k3_d[2*out_pol+in_pol][index] = $signed(error_im[out_pol]) *
              $signed(sample_diff[out_pol][in_pol][index]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int filter = 0; filter < Filters; filter++) begin
        for (int index = 0; index < Taps; index++) begin
          k1[filter][index] <= k1_d[filter][index];
          k2[filter][index] <= k2_d[filter][index];
          k3[filter][index] <= k3_d[filter][index];
        end
      end
    end
  end

endmodule
