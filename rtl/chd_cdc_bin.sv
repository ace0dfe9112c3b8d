// Response multiply of one bin

module chd_cdc_bin
  import chd_pkg::*;
  import chd_cdc_table_pkg::*;
#(
    parameter int Points   = 64,
    parameter int Bin      = 0,
    parameter bit Centring = 1'b0
) (
    input logic clk,

    input logic      [     6:0] valid_stage,
    input spectrum_t [Pols-1:0] spectrum_h0,
    input tau_t                 tau,
    input logic      [    15:0] phase_h1,
    input logic      [    11:0] magnitude,

    output spectrum_t [Pols-1:0] spectrum_h7
);

  localparam int PointsLog2 = $clog2(Points);
  localparam int Index = Bin < Points / 2 ? Bin : Points - Bin;
  localparam logic signed [10:0] Signed = Bin < Points / 2 ? 11'(Bin) : 11'(Bin - Points);
  localparam logic [11:0] Magnitude = cdc_magnitude(Points, Index);
  localparam int Width = SpectrumWidth;

  typedef logic signed [Width-1:0] value_t;

  function automatic value_t round_saturate(input logic signed [31:0] value);
    logic signed [31:0] rounded;
    rounded = (value + 32'sd1024) >>> 11;
    if (rounded > 32'sd8191) begin
      return 14'sd8191;
    end else if (rounded < -32'sd8192) begin
      return -14'sd8192;
    end
    return Width'(rounded);
  endfunction

  // Take the leaf of the delay tree
  tau_t tau_q;

  always_ff @(posedge clk) begin
    tau_q <= tau;
  end

  // Form the delay phase
  logic signed [22:0] linear_h1;

  always_ff @(posedge clk) begin
    if (valid_stage[0]) begin
      linear_h1 <= Signed * tau_q;
    end
  end

  // Combine the phase terms
  /* verilator lint_off UNUSEDSIGNAL */
  logic [19:0] theta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 9:0] phase_h2;

  // Subtract a quarter turn per bin (a fixed delay of S/2 samples) to centre the two-sided
  // dispersion response in the half of the block that is kept.
  localparam logic [19:0] Centre = 20'(32'(Signed) <<< 18);

  assign theta = {phase_h1, 4'd0} - 20'(32'(linear_h1) <<< (10 - PointsLog2)) - Centre;

  always_ff @(posedge clk) begin
    if (valid_stage[1]) begin
      phase_h2 <= theta[19:10];
    end
  end

  // Look up cosine and sine
  logic [7:0] table_index;
  logic signed [11:0] sine;
  logic signed [11:0] cosine;
  logic signed [11:0] cos_h3;
  logic signed [11:0] sin_h3;

  assign table_index = phase_h2[7:0];
  assign sine = $signed(CdcSineQuarter[table_index]);
  assign cosine = $signed(CdcSineQuarter[8'd255-table_index]);

  always_ff @(posedge clk) begin
    if (valid_stage[2]) begin
      case (phase_h2[9:8])
        2'd0: begin
          cos_h3 <= cosine;
          sin_h3 <= sine;
        end
        2'd1: begin
          cos_h3 <= -sine;
          sin_h3 <= cosine;
        end
        2'd2: begin
          cos_h3 <= -cosine;
          sin_h3 <= -sine;
        end
        default: begin
          cos_h3 <= sine;
          sin_h3 <= -cosine;
        end
      endcase
    end
  end

  // Pre-add the complex product
  logic signed [11:0] cos_h4;
  logic signed [12:0] sin_minus_cos_h4;
  logic signed [12:0] cos_plus_sin_h4;

  always_ff @(posedge clk) begin
    if (valid_stage[3]) begin
      cos_h4 <= cos_h3;
      sin_minus_cos_h4 <= 13'(sin_h3) - 13'(cos_h3);
      cos_plus_sin_h4 <= 13'(cos_h3) + 13'(sin_h3);
    end
  end

  // Select centred or fixed magnitude
  logic signed [12:0] gain_h0;

  if (Centring) begin : g_centring
    logic [11:0] magnitude_q;

    always_ff @(posedge clk) begin
      magnitude_q <= magnitude;
    end

    assign gain_h0 = $signed({1'b0, magnitude_q});
  end else begin : g_fixed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [11:0] unused_magnitude;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_magnitude = magnitude;
    assign gain_h0 = $signed({1'b0, Magnitude});
  end

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    // Apply the magnitude
    logic signed [Width+12:0] real_scaled_h2;
    logic signed [Width+12:0] imag_scaled_h2;
    value_t real_h3;
    value_t imag_h3;

    chd_cdc_mult #(
        .WidthA(Width),
        .WidthB(13)
    ) u_real_magnitude (
        .clk       (clk),
        .enable_s1 (valid_stage[0]),
        .enable_s2 (valid_stage[1]),
        .a         (spectrum_h0[pol].re),
        .b         (gain_h0),
        .product_s2(real_scaled_h2)
    );

    chd_cdc_mult #(
        .WidthA(Width),
        .WidthB(13)
    ) u_imag_magnitude (
        .clk       (clk),
        .enable_s1 (valid_stage[0]),
        .enable_s2 (valid_stage[1]),
        .a         (spectrum_h0[pol].im),
        .b         (gain_h0),
        .product_s2(imag_scaled_h2)
    );

    always_ff @(posedge clk) begin
      if (valid_stage[2]) begin
        real_h3 <= round_saturate(32'(real_scaled_h2));
        imag_h3 <= round_saturate(32'(imag_scaled_h2));
      end
    end

    logic signed [Width-1:0] real_h4;
    logic signed [Width-1:0] imag_h4;
    logic signed [  Width:0] sum_h4;

    always_ff @(posedge clk) begin
      if (valid_stage[3]) begin
        real_h4 <= real_h3;
        imag_h4 <= imag_h3;
        sum_h4  <= (Width + 1)'(real_h3) + (Width + 1)'(imag_h3);
      end
    end

    // Form three real products
    logic signed [Width+12:0] k1_h6;
    logic signed [Width+12:0] k2_h6;
    logic signed [Width+12:0] k3_h6;

    chd_cdc_mult #(
        .WidthA(Width + 1),
        .WidthB(12)
    ) u_k1 (
        .clk       (clk),
        .enable_s1 (valid_stage[4]),
        .enable_s2 (valid_stage[5]),
        .a         (sum_h4),
        .b         (cos_h4),
        .product_s2(k1_h6)
    );

    chd_cdc_mult #(
        .WidthA(Width),
        .WidthB(13)
    ) u_k2 (
        .clk       (clk),
        .enable_s1 (valid_stage[4]),
        .enable_s2 (valid_stage[5]),
        .a         (real_h4),
        .b         (sin_minus_cos_h4),
        .product_s2(k2_h6)
    );

    chd_cdc_mult #(
        .WidthA(Width),
        .WidthB(13)
    ) u_k3 (
        .clk       (clk),
        .enable_s1 (valid_stage[4]),
        .enable_s2 (valid_stage[5]),
        .a         (imag_h4),
        .b         (cos_plus_sin_h4),
        .product_s2(k3_h6)
    );

    always_ff @(posedge clk) begin
      if (valid_stage[6]) begin
        spectrum_h7[pol].re <= round_saturate(32'(k1_h6) - 32'(k3_h6));
        spectrum_h7[pol].im <= round_saturate(32'(k1_h6) + 32'(k2_h6));
      end
    end
  end

endmodule
