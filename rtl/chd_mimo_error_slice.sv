// CMA and RDE error

module chd_mimo_error_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                   clk,
    input  logic        [ErrorStage:FilterLatency] stage_enable,
    input  symbol_t                                symbol,
    input  mode_t                                  mode,
    input  logic                                   rde,
    input  ring_power_t                            ring,
    output logic signed [             ZgWidth-1:0] reduced_re,
    output logic signed [             ZgWidth-1:0] reduced_im,
    output logic        [          PowerWidth-1:0] power,
    output logic signed [          ErrorWidth-1:0] error_re,
    output logic signed [          ErrorWidth-1:0] error_im,
    output logic signed [       ErrorSumWidth-1:0] error_sum,
    output logic        [             DgWidth-2:0] dispersion
);

  localparam int DgFullWidth = DistanceWidth - DgShift;

  logic [SquareWidth-1:0] square_re_q;
  logic [SquareWidth-1:0] square_im_q;
  logic signed [ZgWidth-1:0] reduced_re_q;
  logic signed [ZgWidth-1:0] reduced_im_q;
  logic signed [ZgWidth:0] reduced_sum_q;
  logic [SquareWidth-1:0] magnitude_q;
  logic signed [ZgWidth-1:0] reduced_re_s2;
  logic signed [ZgWidth-1:0] reduced_im_s2;
  logic signed [ZgWidth:0] reduced_sum_s2;
  logic signed [DgFullWidth-1:0] distance_cma_q;
  logic signed [DgFullWidth-1:0] distance_inner_q;
  logic signed [DgFullWidth-1:0] distance_middle_q;
  logic signed [DgFullWidth-1:0] distance_outer_q;
  logic ring_low_q;
  logic ring_high_q;
  logic signed [ZgWidth-1:0] reduced_re_s3;
  logic signed [ZgWidth-1:0] reduced_im_s3;
  logic signed [ZgWidth:0] reduced_sum_s3;
  logic signed [DgFullWidth-1:0] dg_full;
  logic signed [DgWidth-1:0] dg;
  logic signed [ErrorWidth-1:0] error_re_q;
  logic signed [ErrorWidth-1:0] error_im_q;
  logic signed [ErrorSumWidth-1:0] error_sum_q;
  logic [DgWidth-2:0] dispersion_q;
  logic signed [2*EqWidth-1:0] square_re;
  logic signed [2*EqWidth-1:0] square_im;
  logic signed [ErrorWidth-1:0] error_re_d;
  logic signed [ErrorWidth-1:0] error_im_d;
  logic signed [ErrorSumWidth-1:0] error_sum_d;
  logic signed [DistanceWidth-1:0] radius_cma;

  // Keep only the bits of R^2 - p that reach dg
  function automatic logic signed [DgFullWidth-1:0] distance_top(
      logic signed [DistanceWidth-1:0] radius, logic [SquareWidth-1:0] magnitude);
    return DgFullWidth'((radius - $signed({1'b0, magnitude})) >>> DgShift);
  endfunction

  // Square and reduce the symbol
  assign square_re = $signed(symbol.re) * $signed(symbol.re);
  assign square_im = $signed(symbol.im) * $signed(symbol.im);

  always_ff @(posedge clk) begin
    if (stage_enable[FilterLatency]) begin
      square_re_q <= SquareWidth'(square_re);
      square_im_q <= SquareWidth'(square_im);
      reduced_re_q <= {symbol.re[EqWidth-1:ZgShift], 1'b1};
      reduced_im_q <= {symbol.im[EqWidth-1:ZgShift], 1'b1};
      reduced_sum_q <= $signed(
          {symbol.re[EqWidth-1:ZgShift], 1'b1}
      ) + $signed(
          {symbol.im[EqWidth-1:ZgShift], 1'b1}
      );
    end
  end

  // Add the squares
  always_ff @(posedge clk) begin
    if (stage_enable[MagnitudeStage]) begin
      magnitude_q <= square_re_q + square_im_q;
      reduced_re_s2 <= reduced_re_q;
      reduced_im_s2 <= reduced_im_q;
      reduced_sum_s2 <= reduced_sum_q;
    end
  end

  // Distances to radius and rings
  assign radius_cma = (mode == Mode16qam) ? DistanceWidth'(RadiusQam) : DistanceWidth'(RadiusQpsk);

  always_ff @(posedge clk) begin
    if (stage_enable[DistanceStage]) begin
      distance_cma_q <= distance_top(radius_cma, magnitude_q);
      distance_inner_q <= distance_top(DistanceWidth'(ring.inner), magnitude_q);
      distance_middle_q <= distance_top(DistanceWidth'(ring.middle), magnitude_q);
      distance_outer_q <= distance_top(DistanceWidth'(ring.outer), magnitude_q);
      ring_low_q <= magnitude_q < SquareWidth'(ring.low_limit);
      ring_high_q <= magnitude_q >= SquareWidth'(ring.high_limit);
      reduced_re_s3 <= reduced_re_s2;
      reduced_im_s3 <= reduced_im_s2;
      reduced_sum_s3 <= reduced_sum_s2;
    end
  end

  // Select radius, clamp, scale
  always_comb begin
    if (!rde) begin
      dg_full = distance_cma_q;
    end else if (ring_low_q) begin
      dg_full = distance_inner_q;
    end else if (ring_high_q) begin
      dg_full = distance_outer_q;
    end else begin
      dg_full = distance_middle_q;
    end
    if (dg_full > DgFullWidth'(DgLimit)) begin
      dg = DgWidth'(DgLimit);
    end else if (dg_full < -DgFullWidth'(DgLimit)) begin
      dg = DgWidth'(-DgLimit);
    end else begin
      dg = dg_full[DgWidth-1:0];
    end
  end

  assign error_re_d  = reduced_re_s3 * dg;
  assign error_im_d  = reduced_im_s3 * dg;
  assign error_sum_d = reduced_sum_s3 * dg;

  always_ff @(posedge clk) begin
    if (stage_enable[ErrorStage]) begin
      error_re_q   <= error_re_d;
      error_im_q   <= error_im_d;
      error_sum_q  <= error_sum_d;
      dispersion_q <= (DgWidth - 1)'(dg < 0 ? -dg : dg);
    end
  end

  assign reduced_re = reduced_re_s2;
  assign reduced_im = reduced_im_s2;
  assign power = PowerWidth'(magnitude_q >> PowerShift);
  assign error_re = error_re_q;
  assign error_im = error_im_q;
  assign error_sum = error_sum_q;
  assign dispersion = dispersion_q;

endmodule
